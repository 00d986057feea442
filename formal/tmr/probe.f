rtl/common/mnc_tmr_copy.sv
rtl/common/mnc_tmr_reg.sv
formal/tmr/mnc_tmr_probe.sv
