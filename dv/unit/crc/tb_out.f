-f rtl/common/common.f
rtl/crc/mnc_crc_step.sv
rtl/crc/mnc_crc_check.sv
rtl/crc/mnc_crc_hd_buf.sv
rtl/crc/mnc_crc_extract.sv
rtl/crc/mnc_crc.sv
dv/unit/crc/tb_out.sv
