rtl/dec/mnc_dec_pkg.sv
rtl/dec/mnc_dec_parity.sv
rtl/dec/mnc_dec_row.sv
rtl/dec/mnc_dec_rot_check.sv
rtl/dec/mnc_dec_tables.sv
rtl/dec/mnc_dec_sb.sv
rtl/dec/mnc_dec_look.sv
rtl/dec/mnc_dec_paths.sv
rtl/dec/mnc_dec_iter.sv
rtl/dec/mnc_dec_issue.sv
rtl/dec/mnc_dec_readout.sv
rtl/dec/mnc_dec_dp.sv
rtl/dec/mnc_dec_wseq.sv
rtl/dec/mnc_dec_lockstep.sv
rtl/dec/mnc_dec_block.sv
rtl/dec/mnc_dec_ctl.sv
rtl/dec/mnc_dec.sv
