[tasks]
depth13: bmc
depth14: bmc
cover

[options]
bmc: mode bmc
bmc: aigsmt none
depth13: depth 13
depth14: depth 14
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DMNC_DMA_BURST_BEATS=4 -DMNC_DMA_RD_SLOTS=2 -DMNC_DMA_RD_QUEUE_DEPTH=4 -f formal/dma/rd.f --top mnc_dma_rd_prove
prep -top mnc_dma_rd_prove
bmc: flatten
bmc: memory_map -formal
bmc: opt -full
bmc: techmap
bmc: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl
formal
