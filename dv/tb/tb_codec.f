+define+MNC_TB_CODEC
-f rtl/mnc_codec.f
-f dv/model/model.f
+incdir+dv/tb
dv/tb/mnc_tb_apb_if.sv
dv/tb/mnc_tb_pkg.sv
dv/tb/mnc_tb_axi_mem.sv
dv/tb/tb.sv
