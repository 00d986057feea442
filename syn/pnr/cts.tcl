# port clock latency and the timing repair after the clock tree
# The insertion delay at the fast corner is about half that at the slow corner, so the
# latency is the mean of the latest arrivals for setup and of the earliest for hold.
set late 0.0
set early 0.0
set count 0
foreach pin [all_registers -clock_pins] {
  set late_arrival [get_property $pin arrival_max_rise]
  set early_arrival [get_property $pin arrival_min_rise]
  if {$late_arrival ne "" && $early_arrival ne ""} {
    set late [expr {$late + $late_arrival}]
    set early [expr {$early + $early_arrival}]
    incr count
  }
}
if {$count == 0} {
  error "no register clock pin has an arrival after the clock tree"
}
set late [expr {$late / $count}]
set early [expr {$early / $count}]
puts "port clock source latency $early ns early and $late ns late over $count register clock pins"
set_clock_latency -source -max $late [get_clocks clk_port]
set_clock_latency -source -min $early [get_clocks clk_port]

# the flow's own repair is skipped in this step, so that it runs with the latency set
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
