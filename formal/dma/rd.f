rtl/common/mnc_pkg.sv
rtl/common/mnc_secded_enc.sv
rtl/common/mnc_secded_dec.sv
rtl/common/mnc_tmr_copy.sv
formal/common/mnc_tmr_reg_plain.sv
rtl/common/mnc_err_reg.sv
rtl/common/mnc_ram_1r1w.sv
rtl/dma/mnc_dma_pkg.sv
rtl/dma/mnc_dma_arb.sv
rtl/dma/mnc_dma_fifo.sv
rtl/dma/mnc_dma_rd_split.sv
rtl/dma/mnc_dma_rd_deliver.sv
rtl/dma/mnc_dma_rd.sv
formal/dma/mnc_dma_rd_proof_pkg.sv
formal/dma/mnc_dma_rd_check.sv
formal/dma/mnc_dma_rd_prove.sv
