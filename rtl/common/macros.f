+define+MNC_SRAM_MACROS
rtl/common/mnc_sram_cell.sv
rtl/common/mnc_ram_macro.sv
