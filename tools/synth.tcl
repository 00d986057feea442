# gatesyn tools/synth.tcl OUT_DIR TOP FILELIST.. [-- KEEP_MODULE..]
# reads the settings of the run from the environment that tools/synth.mk sets

set out_dir [lindex $argv 0]
set top [lindex $argv 1]
set rest [lrange $argv 2 end]
set split [lsearch -exact $rest --]
if {$split < 0} {
  set lists $rest
  set keep_modules {}
} else {
  set lists [lrange $rest 0 [expr {$split - 1}]]
  set keep_modules [lrange $rest [expr {$split + 1}] end]
}
file mkdir $out_dir

# file lists, with nested -f and +define+
proc read_list {path files_var defines_var} {
  upvar $files_var files
  upvar $defines_var defines
  set handle [open $path]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $handle] {}]
  close $handle
  set next_is_list 0
  foreach word $words {
    if {$next_is_list} {
      read_list $word files defines
      set next_is_list 0
    } elseif {$word eq "-f"} {
      set next_is_list 1
    } elseif {[string match +define+* $word]} {
      foreach define [split [string range $word 8 end] +] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      lappend files $word
    }
  }
}

set files {}
set defines {}
foreach list $lists {
  read_list $list files defines
}

# libraries, cells first, macros last
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}
set_thread_count $::env(SYNTH_THREADS)
set_design_rules -same_polarity

# the RAM wrapper keeps the words past a macro's depth in a flop bank on purpose,
# and such a bank at ZMax = 384 holds over 4,096 bits
set_memory_limit $::env(SYNTH_MEM_MAX_BITS)

set read_args [list -top $top]
foreach define $defines {
  lappend read_args -define $define
}
foreach parameter $::env(SYNTH_PARAMS) {
  lappend read_args -parameter $parameter
}
read_rtl {*}$read_args {*}$files

if {[llength $keep_modules] > 0} {
  set_keep_hierarchy {*}$keep_modules
}
read_sdc $::env(SYNTH_SDC)

# the stages guide the equivalence checker and leave the netlist as it is
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate > $out_dir/estimate.rpt
report_checks -group_count 1000000 -format end > $out_dir/endpoints.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
write_netlist $out_dir/$top.v

# worst distinct paths of each kept unit, the top and the ports
# Endpoints that differ only in bit, lane or copy indices count as one path, so that a
# wide register does not fill the list of its unit with copies of one path.
proc path_group {endpoint} {
  set parts [split $endpoint /]
  if {[llength $parts] == 1} {
    return ports
  }
  if {[llength $parts] == 2} {
    return top
  }
  return [path_shape [lindex $parts 0]]
}

proc path_shape {name} {
  regsub -all {\[[0-9]+\]} $name {} name
  regsub -all {u_copy[0-9]+} $name u_copy name
  return $name
}

set worst [dict create]
set handle [open $out_dir/endpoints.rpt]
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?} $line -> endpoint slack start]} {
    continue
  }
  set group [path_group $endpoint]
  set shape "[path_shape $start] [path_shape $endpoint]"
  if {![dict exists $worst $group $shape]
      || $slack < [lindex [dict get $worst $group $shape] 0]} {
    dict set worst $group $shape [list $slack $endpoint]
  }
}
close $handle

# a query took some 13 s on the whole 384-lane build, so all groups share one
set unit_paths $out_dir/unit_paths.rpt
set handle [open $unit_paths w]
set pins {}
foreach group [lsort [dict keys $worst]] {
  set ranked [lsort -real -index 0 [dict values [dict get $worst $group]]]
  puts $handle "Group $group, [llength $ranked] distinct paths"
  foreach entry [lrange $ranked 0 9] {
    lappend pins [lindex $entry 1]
  }
}
close $handle
report_checks -to $pins -path_count [llength $pins] >> $unit_paths
