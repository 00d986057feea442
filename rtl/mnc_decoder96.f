-f rtl/mnc_decoder.f
rtl/top/mnc_top_zmax96.sv
