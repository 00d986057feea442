+define+MNC_SRAM_MACROS
rtl/common/mnc_sram_2p_cell.sv
rtl/common/mnc_sram_1p_cell.sv
rtl/common/mnc_ram_1r1w_macro.sv
rtl/common/mnc_ram_1rw_macro.sv
