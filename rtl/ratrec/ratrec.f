rtl/ratrec/mnc_ratrec_div.sv
rtl/ratrec/mnc_ratrec_split.sv
rtl/ratrec/mnc_ratrec_stream.sv
rtl/ratrec/mnc_ratrec_buf.sv
rtl/ratrec/mnc_ratrec_wb.sv
rtl/ratrec/mnc_ratrec.sv
