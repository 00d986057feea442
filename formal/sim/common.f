-f dv/unit/common/tb.f
formal/common/mnc_fifo_check.sv
formal/common/mnc_tmr_reg_check.sv
formal/sim/mnc_common_bind.sv
