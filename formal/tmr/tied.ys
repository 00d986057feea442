read_verilog @NETLIST@
prep -flatten -top @TOP@
splitnets w:*.u_copy0.d_i
setattr -set keep 1 w:*.u_copy0.d_i*
opt_clean
write_rtlil @TIED@
