rtl/enc/mnc_enc_core.sv
rtl/enc/mnc_enc_out.sv
rtl/enc/mnc_enc.sv
