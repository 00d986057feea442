-f dv/tb/tb.f
formal/common/mnc_fifo_check.sv
formal/regs/mnc_regs_queue_check.sv
formal/regs/mnc_regs_push_check.sv
formal/sim/mnc_top_bind.sv
