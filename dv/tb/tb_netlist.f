rtl/common/mnc_pkg.sv
-f dv/model/model.f
+incdir+dv/tb
dv/tb/mnc_tb_apb_if.sv
dv/tb/mnc_tb_pkg.sv
dv/tb/mnc_tb_axi_mem.sv
dv/tb/tb_netlist.sv
