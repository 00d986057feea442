rtl/regs/mnc_regs_pkg.sv
rtl/regs/mnc_regs_queue.sv
rtl/regs/mnc_regs_ring.sv
rtl/regs/mnc_regs_log.sv
rtl/regs/mnc_regs_cfg.sv
rtl/regs/mnc_regs_status.sv
rtl/regs/mnc_regs.sv
