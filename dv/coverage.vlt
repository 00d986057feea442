`verilator_config
// the report counts rtl/ alone, so the testbenches, models and formal checkers carry no line
// counters, which keeps their large initial blocks smaller to compile and faster to run; their
// cover properties and covergroups still count
coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
coverage_off -file "*verilated_std.sv"
