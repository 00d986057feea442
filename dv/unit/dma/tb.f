-f rtl/common/common.f
-f rtl/dma/dma.f
dv/tb/mnc_tb_axi_mem.sv
dv/unit/dma/tb.sv
