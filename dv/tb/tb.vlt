`verilator_config
// testbench models update their queues with blocking statements inside clocked processes
lint_off -rule BLKSEQ -file "*dv/tb/*"
// statistics and knobs start from a declared value and are updated by the models
lint_off -rule PROCASSINIT -file "*dv/tb/*"
// job and record fields are read by some tests only, and the APB interface is used through the host class
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"
// the package holds the register map and the job, scoreboard and host classes together
lint_off -rule DECLFILENAME -file "*dv/tb/*"
// the field name queue is taken from the record format
lint_off -rule SYMRSVDWORD -file "*dv/tb/*"
lint_off -rule SYMRSVDWORD -file "*mnc_pkg.sv"
// the upset injector forces and releases every flop of the design, which counts as a second
// writer; make lint checks the design for multiple drivers without the testbench
lint_off -rule MULTIDRIVEN -file "*rtl/*"
// the injector builds the flipped value of any copy in one wide vector and forces the low bits
lint_off -rule WIDTHTRUNC -file "*dv/tb/mnc_tb_upset.svh" -match "*tmr_flip_value*"
