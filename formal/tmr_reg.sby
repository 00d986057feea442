[tasks]
pdr
cover

[options]
pdr: mode prove
cover: mode cover
cover: depth 8

[engines]
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL rtl/common/mnc_pkg.sv rtl/common/mnc_tmr_reg.sv formal/common/mnc_tmr_copy_upset.sv formal/common/mnc_tmr_reg_check.sv formal/common/mnc_tmr_reg_prove.sv --top mnc_tmr_reg_prove
hierarchy -top mnc_tmr_reg_prove
flatten
delete -port mnc_tmr_reg_prove/copy0_i mnc_tmr_reg_prove/copy1_i mnc_tmr_reg_prove/copy2_i
connect -set copy0_i u_dut.u_copy0.value_q
connect -set copy1_i u_dut.u_copy1.value_q
connect -set copy2_i u_dut.u_copy2.value_q
connect -set u_dut.u_copy0.upset upset0_i
connect -set u_dut.u_copy1.upset upset1_i
connect -set u_dut.u_copy2.upset upset2_i
prep -top mnc_tmr_reg_prove
check -assert

[files]
rtl
formal
