`verilator_config
// result fields and helpers of the model classes are read by the testbenches, not inside the package
lint_off -rule UNUSEDSIGNAL -file "*dv/model/*"
lint_off -rule UNUSEDPARAM -file "*dv/model/*"
// the model is split into one include file per class
lint_off -rule DECLFILENAME -file "*dv/model/*"
