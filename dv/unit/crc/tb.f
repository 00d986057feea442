-f rtl/common/common.f
rtl/crc/mnc_crc_hd_buf.sv
dv/unit/crc/tb.sv
