rtl/ratmatch/mnc_ratmatch_div.sv
rtl/ratmatch/mnc_ratmatch_fill.sv
rtl/ratmatch/mnc_ratmatch_read.sv
rtl/ratmatch/mnc_ratmatch_pack.sv
rtl/ratmatch/mnc_ratmatch_stream.sv
rtl/ratmatch/mnc_ratmatch.sv
