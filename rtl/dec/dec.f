rtl/dec/mnc_dec_parity.sv
rtl/dec/mnc_dec_tables.sv
rtl/dec/mnc_dec_sb.sv
rtl/dec/mnc_dec_iter.sv
rtl/dec/mnc_dec_dp.sv
rtl/dec/mnc_dec_wseq.sv
rtl/dec/mnc_dec_ctl.sv
rtl/dec/mnc_dec.sv
