# port clock latency and the timing repair after the clock tree
set total 0.0
set count 0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival ne ""} {
    set total [expr {$total + $arrival}]
    incr count
  }
}
if {$count == 0} {
  error "no register clock pin has an arrival after the clock tree"
}
set latency [expr {$total / $count}]
puts "port clock source latency $latency ns over $count register clock pins"
set_clock_latency -source $latency [get_clocks clk_port]

# A maximum delay ends at the port without the capture clock's latency, so the budget of a
# path straight through the unit grows by the latency that its start now has.
set period [get_property [get_clocks clk_port] period]
set_max_delay [expr {1.15 * $period + $latency}] -from [all_inputs -no_clocks] -to [all_outputs]

# the flow's own repair is skipped in this step, so that it runs with the latency set
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
