rtl/crc/mnc_crc_step.sv
rtl/crc/mnc_crc_check.sv
rtl/crc/mnc_crc_hd_buf.sv
rtl/crc/mnc_crc_extract.sv
rtl/crc/mnc_crc.sv
rtl/crc/mnc_crc_attach_crc.sv
rtl/crc/mnc_crc_attach_read.sv
rtl/crc/mnc_crc_attach_pack.sv
rtl/crc/mnc_crc_attach.sv
