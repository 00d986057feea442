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
delete -port mnc_regs_prove/push_i mnc_regs_prove/full_i mnc_regs_prove/first_i mnc_regs_prove/wait_i mnc_regs_prove/request_i
connect -set push_i u_dut.push
connect -set full_i u_dut.queue_full
connect -set first_i u_dut.phase[0]
connect -set wait_i u_dut.read_wait_q
connect -set request_i u_dut.request
prep -top mnc_regs_prove
check -assert

[files]
rtl
formal
