[tasks]
control_kind
control_pdr
control_bmc
data_bmc
data_bmc8
cover

[options]
control_kind: mode prove
control_kind: depth 4
control_pdr: mode prove
control_bmc: mode bmc
control_bmc: depth 16
data_bmc: mode bmc
data_bmc: depth 7
data_bmc8: mode bmc
data_bmc8: depth 8
cover: mode cover
cover: depth 16

[engines]
control_kind: smtbmc yices
control_pdr: abc pdr
control_bmc: abc bmc3
data_bmc: abc bmc3
data_bmc8: abc bmc3
cover: smtbmc yices

[script]
control_pdr: read_slang -DFORMAL -G Depth=2 -G FreeBits=0 -G DataChecks=0 -f rtl/common/common.f formal/regs/mnc_regs_queue_check.sv rtl/regs/mnc_regs_queue.sv formal/regs/mnc_regs_queue_prove.sv --top mnc_regs_queue_prove
control_bmc: read_slang -DFORMAL -G Depth=2 -G FreeBits=0 -f rtl/common/common.f formal/regs/mnc_regs_queue_check.sv rtl/regs/mnc_regs_queue.sv formal/regs/mnc_regs_queue_prove.sv --top mnc_regs_queue_prove
data_bmc: read_slang -DFORMAL -G Depth=2 -f rtl/common/common.f formal/regs/mnc_regs_queue_check.sv rtl/regs/mnc_regs_queue.sv formal/regs/mnc_regs_queue_prove.sv --top mnc_regs_queue_prove
data_bmc8: read_slang -DFORMAL -G Depth=2 -f rtl/common/common.f formal/regs/mnc_regs_queue_check.sv rtl/regs/mnc_regs_queue.sv formal/regs/mnc_regs_queue_prove.sv --top mnc_regs_queue_prove
cover: read_slang -DFORMAL -G Depth=2 -G FreeBits=4 -f rtl/common/common.f formal/regs/mnc_regs_queue_check.sv rtl/regs/mnc_regs_queue.sv formal/regs/mnc_regs_queue_prove.sv --top mnc_regs_queue_prove
control_kind: read_slang -DFORMAL -G Depth=2 -G FreeBits=0 -G DataChecks=0 -G Helpers=1 -f rtl/common/common.f formal/regs/mnc_regs_queue_check.sv rtl/regs/mnc_regs_queue.sv formal/regs/mnc_regs_queue_prove.sv --top mnc_regs_queue_prove
control_kind: hierarchy -top mnc_regs_queue_prove
control_kind: flatten
control_kind: delete -port mnc_regs_queue_prove/pop_state_i mnc_regs_queue_prove/taken_i mnc_regs_queue_prove/reading_i mnc_regs_queue_prove/presenting_i mnc_regs_queue_prove/expected_queue_i mnc_regs_queue_prove/expected_seq_i
control_kind: connect -set pop_state_i u_dut.pop_state
control_kind: connect -set taken_i u_check.taken_q
control_kind: connect -set reading_i u_check.reading_q
control_kind: connect -set presenting_i u_check.presenting_q
control_kind: connect -set expected_queue_i u_check.expected_queue_q
control_kind: connect -set expected_seq_i u_check.expected_seq_q
prep -top mnc_regs_queue_prove

[files]
rtl
formal
