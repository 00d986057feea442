# port clock and the timing repair after the clock tree
# The port clock is defined anew on the register clock pin nearest the mean arrival at both
# corners and propagated, so it follows the tree at each corner and through routing. A source
# latency can't do that, because the insertion delay at the fast corner is about half that at
# the slow one, and under on-chip variation a hold check at an output captures at its late
# value.
set arrivals {}
set late_sum 0.0
set early_sum 0.0
foreach pin [all_registers -clock_pins] {
  set late [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {$late ne "" && $early ne ""} {
    lappend arrivals [list $pin $late $early]
    set late_sum [expr {$late_sum + $late}]
    set early_sum [expr {$early_sum + $early}]
  }
}
if {[llength $arrivals] == 0} {
  error "no register clock pin has an arrival after the clock tree"
}
set late_mean [expr {$late_sum / [llength $arrivals]}]
set early_mean [expr {$early_sum / [llength $arrivals]}]

set best_cost ""
foreach entry $arrivals {
  lassign $entry pin late early
  set cost [expr {abs($late - $late_mean) / $late_mean + abs($early - $early_mean) / $early_mean}]
  if {$best_cost eq "" || $cost < $best_cost} {
    set best_cost $cost
    set best $entry
  }
}
lassign $best pin late early
puts "port clock at [get_full_name $pin], $early ns and $late ns against means of\
  $early_mean ns and $late_mean ns over [llength $arrivals] register clock pins"

set clock_port [get_ports clk_i]
create_generated_clock -name clk_port -source $clock_port -master_clock clk -divide_by 1 $pin
set_propagated_clock [get_clocks clk_port]

# the flow's own repair is skipped in this step, so that it runs with the port clock set
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
