[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 2
cover: mode cover
cover: depth 40

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -f rtl/common/common.f -f rtl/regs/regs.f formal/regs/mnc_regs_prove.sv --top mnc_regs_prove
hierarchy -top mnc_regs_prove
flatten
delete -port mnc_regs_prove/push_i mnc_regs_prove/full_i
connect -set push_i u_dut.push
connect -set full_i u_dut.queue_full
prep -top mnc_regs_prove
check -assert

[files]
rtl
formal
