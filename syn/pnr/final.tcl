# worst slacks at each corner and unrouted nets, after the flow's final extraction
set handle [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $handle "setup_slack $corner [worst_slack -max -corner $corner]"
  puts $handle "hold_slack $corner [worst_slack -min -corner $corner]"
}

# a signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets $unrouted"
close $handle
