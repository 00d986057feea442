# one unit of the 96-lane build at 64 MHz
create_clock -name clk -period 15.625 [get_ports clk_i]
set period [get_property [get_clocks clk] period]

# The ports are timed against a copy of the clock that reaches no pin. The clock tree step
# gives it the unit's mean insertion delay as source latency, because the registers of the
# neighbouring units see the top's clock as late as this unit's registers do.
create_clock -name clk_port -period $period

# Jitter shortens a cycle but leaves a hold check, which compares an edge with itself, so
# hold keeps a small margin for skew alone.
set_clock_uncertainty -setup 0.3 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 0.1 [get_clocks {clk clk_port}]

# Every port of a unit meets another unit through the top, so the period is split at the
# boundary. A unit settles its outputs within 40 % of the period and has 40 % for its
# inputs, and 5 % is kept for the wires and gates of the top on either side of a unit.
# A path straight through a unit, such as a ready that depends on the data offered,
# gets the 10 % left over.
set unit_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max [expr {0.45 * $period}] $unit_inputs
set_output_delay -clock clk_port -max [expr {0.6 * $period}] [all_outputs]
set_max_delay [expr {1.15 * $period}] -from $unit_inputs -to [all_outputs]

# A register of the driving unit changes its output no sooner than 0.2 ns after the edge
# at the fast corner, and the receiving unit asks for no hold time beyond the edge.
set_input_delay -clock clk_port -min 0.2 $unit_inputs
set_output_delay -clock clk_port -min 0.0 [all_outputs]

# The reset comes from the synchronizer's register in the top with no logic after it, so
# its release is given 20 % of the period to reach the unit and the rest for the unit's
# own reset tree.
set_input_delay -clock clk_port -max [expr {0.2 * $period}] [get_ports rst_ni]
