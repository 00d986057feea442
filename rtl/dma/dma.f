rtl/dma/mnc_dma_pkg.sv
rtl/dma/mnc_dma_arb.sv
rtl/dma/mnc_dma_fifo.sv
rtl/dma/mnc_dma_rd_split.sv
rtl/dma/mnc_dma_rd_deliver.sv
rtl/dma/mnc_dma_rd.sv
rtl/dma/mnc_dma_wr.sv
rtl/dma/mnc_dma.sv
