rtl/ratrec/mnc_ratrec_pkg.sv
rtl/ratrec/mnc_ratrec_div.sv
rtl/ratrec/mnc_ratrec_split.sv
rtl/ratrec/mnc_ratrec_fifo.sv
rtl/ratrec/mnc_ratrec_skid.sv
rtl/ratrec/mnc_ratrec_run.sv
rtl/ratrec/mnc_ratrec_stream.sv
rtl/ratrec/mnc_ratrec_engines.sv
rtl/ratrec/mnc_ratrec_load.sv
rtl/ratrec/mnc_ratrec_add.sv
rtl/ratrec/mnc_ratrec_buf.sv
rtl/ratrec/mnc_ratrec_wb.sv
rtl/ratrec/mnc_ratrec.sv
