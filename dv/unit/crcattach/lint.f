-f rtl/common/common.f
rtl/crc/mnc_crc_step.sv
rtl/crc/mnc_crc_attach_crc.sv
rtl/crc/mnc_crc_attach_read.sv
rtl/crc/mnc_crc_attach_pack.sv
rtl/crc/mnc_crc_attach.sv
