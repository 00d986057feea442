`verilator_config
// the package serves several builds, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*/mnc_pkg.sv"
