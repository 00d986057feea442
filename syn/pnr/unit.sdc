# one unit of the 96-lane build at 64 MHz
create_clock -name clk -period 15.625 [get_ports clk_i]
set period [get_property [get_clocks clk] period]

# The ports are timed against a copy of the clock that reaches no pin. The clock tree step
# moves it onto a register clock pin at the unit's mean insertion delay, because the
# registers of the neighbouring units see the top's clock as late as this unit's do.
create_clock -name clk_port -period $period

# Jitter shortens a cycle but leaves a hold check, which compares an edge with itself, so
# hold keeps a small margin for skew alone.
set_clock_uncertainty -setup 0.3 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 0.1 [get_clocks {clk clk_port}]

# Every port of a unit meets another unit through the top, so the period is split at the
# boundary. A unit has 35 % of the period from a register to an output and 45 % from an
# input to a register, and the top keeps 5 % for its wires on each crossing. A path straight
# through a unit, such as a ready that depends on the data offered, has 10 %, so a path from
# a register of one unit through a second unit into a register of a third takes the whole
# period and a path between two neighbours leaves 15 % unused.
set unit_inputs [all_inputs -no_clocks]
set input_delay [expr {0.55 * $period}]
set output_delay [expr {0.65 * $period}]
set_input_delay -clock clk_port -max $input_delay $unit_inputs
set_output_delay -clock clk_port -max $output_delay [all_outputs]

# The DMA's read data and the register unit's descriptor leave their unit from a queue
# or its SRAM macro with no register before the port, and their receivers register them
# after a few gates, using at most 2.2 ns of their 45 % in the routed units. These ports
# move 10 % of the period from the receiving to the sending side. The channel read data
# of rate recovery keeps the uniform split, because the decoder uses 37 % of the period
# from those inputs to its registers.
set_output_delay -clock clk_port -max [expr {0.55 * $period}] [get_ports -quiet {rd_data_o desc_o}]
set_input_delay -clock clk_port -max [expr {0.65 * $period}] \
  [get_ports -quiet {llr_data_i harq_data_i img_data_i rd_data_i desc_i}]

# A maximum delay from an input to an output counts the input delay in the arrival and the
# output delay in the requirement, so it is given as their sum plus the through budget. The
# port clock's latency appears at the start only, so it is ignored at both ends. It stays at
# 130 % on the ports above, so a path through a unit into a moved output gains the 10 % that
# its receiver gave up, and a path from a moved input out of its unit has no budget left.
set_max_delay -ignore_clock_latency [expr {$input_delay + $output_delay + 0.1 * $period}] \
  -from $unit_inputs -to [all_outputs]

# A register of the driving unit changes its output no sooner than 0.2 ns after the edge at
# the fast corner, and every unit holds its outputs for as long.
set_input_delay -clock clk_port -min 0.2 $unit_inputs
set_output_delay -clock clk_port -min -0.2 [all_outputs]

# The reset comes from the synchronizer's register in the top with no logic after it, so
# its release is given 20 % of the period to reach the unit and the rest for the unit's
# own reset tree.
set_input_delay -clock clk_port -max [expr {0.2 * $period}] [get_ports rst_ni]
