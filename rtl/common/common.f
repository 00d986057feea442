rtl/common/mnc_pkg.sv
rtl/common/mnc_secded_enc.sv
rtl/common/mnc_secded_dec.sv
rtl/common/mnc_tmr_copy.sv
rtl/common/mnc_tmr_reg.sv
rtl/common/mnc_err_reg.sv
rtl/common/mnc_rst_sync.sv
rtl/common/mnc_fifo.sv
rtl/common/mnc_ram_1r1w.sv
rtl/common/mnc_ram_1rw.sv
