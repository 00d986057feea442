-f rtl/common/common.f
-f rtl/crc/crc.f
-f rtl/dec/dec.f
-f rtl/dma/dma.f
-f rtl/fault/fault.f
-f rtl/ratrec/ratrec.f
-f rtl/regs/regs.f
-f rtl/sched/sched.f
-f rtl/shift/shift.f
rtl/top/mnc_top.sv
-f dv/model/model.f
+incdir+dv/tb
dv/tb/mnc_tb_apb_if.sv
dv/tb/mnc_tb_pkg.sv
dv/tb/mnc_tb_axi_mem.sv
dv/tb/tb.sv
