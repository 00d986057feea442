[tasks]
depth2_pdr
depth3_pdr
depth2_cover
depth3_cover

[options]
depth2_pdr: mode prove
depth3_pdr: mode prove
depth2_cover: mode cover
depth3_cover: mode cover
depth2_cover: depth 12
depth3_cover: depth 14

[engines]
depth2_pdr: abc pdr
depth3_pdr: abc pdr
depth2_cover: smtbmc yices
depth3_cover: smtbmc yices

[script]
depth2_pdr: read_slang -DFORMAL -G Depth=2 -f rtl/common/common.f formal/common/mnc_fifo_check.sv formal/common/mnc_fifo_prove.sv --top mnc_fifo_prove
depth2_cover: read_slang -DFORMAL -G Depth=2 -f rtl/common/common.f formal/common/mnc_fifo_check.sv formal/common/mnc_fifo_prove.sv --top mnc_fifo_prove
depth3_pdr: read_slang -DFORMAL -G Depth=3 -f rtl/common/common.f formal/common/mnc_fifo_check.sv formal/common/mnc_fifo_prove.sv --top mnc_fifo_prove
depth3_cover: read_slang -DFORMAL -G Depth=3 -f rtl/common/common.f formal/common/mnc_fifo_check.sv formal/common/mnc_fifo_prove.sv --top mnc_fifo_prove
prep -top mnc_fifo_prove

[files]
rtl
formal
