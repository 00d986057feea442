`verilator_config
// the package serves several builds, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*/mnc_pkg.sv"
// struct fields named like C++ words are renamed by the simulator build, which is harmless
lint_off -rule SYMRSVDWORD -file "*/mnc_pkg.sv"
// the synchronizer chain is clocked and its output is the asynchronous reset of the block, as intended
lint_off -rule SYNCASYNCNET -file "*/mnc_rst_sync.sv"
