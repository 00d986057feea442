`verilator_config
// the package serves several builds, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*/mnc_pkg.sv"
// struct fields named like C++ words are renamed by the simulator build, which is harmless
lint_off -rule SYMRSVDWORD -file "*/mnc_pkg.sv"
// assertions disable on the asynchronous reset, and the reset synchronizer's output is the block's
// asynchronous reset, both of which the lint counts as mixed synchronous and asynchronous use
lint_off -rule SYNCASYNCNET
