# layout of one unit of the 96-lane build on the stock flow, read as its DESIGN_CONFIG
MNC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

PNR_UNIT ?= mnc_crc

export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM        = ihp-sg13g2

export SDC_FILE = $(MNC_ROOT)/syn/pnr/unit.sdc
export CORNERS  = slow fast

# sram macros that the ram wrappers may map to
MNC_SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MNC_SRAM_MACROS = RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist \
                  RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist \
                  RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
                  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(MNC_SRAM_MACROS),$(MNC_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(MNC_SRAM_MACROS),$(MNC_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MNC_SRAM_MACROS),$(MNC_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MNC_SRAM_MACROS),$(MNC_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(MNC_SRAM_MACROS),$(MNC_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 10 10
export PDN_TCL           = $(MNC_ROOT)/syn/pnr/pdn.tcl

# At a density of 0.60 the register unit's global routing ended congested at the die edge.
ifeq ($(PNR_UNIT),mnc_regs)
export PLACE_DENSITY = 0.50
endif

# the timing repair after the clock tree runs in the hook, once the port clock is set
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(MNC_ROOT)/syn/pnr/cts.tcl

# hold is repaired with a margin at the fast corner
export HOLD_SLACK_MARGIN = 0.2

# From global to detailed routing, which has no repair of its own, the decoder's hold slack
# into its SRAM macros drops by up to 0.35 ns and its setup slack by up to 0.25 ns, so both
# are repaired with a margin.
ifeq ($(PNR_UNIT),mnc_dec)
export HOLD_SLACK_MARGIN  = 0.4
export SETUP_SLACK_MARGIN = 0.3
endif
export TNS_END_PERCENT   = 100

# decap cells break the kit's metal-1 spacing rule, so only fillers are inserted
export USE_FILL   = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# slacks per corner and unrouted nets for the report script
export POST_FINAL_REPORT_TCL = $(MNC_ROOT)/syn/pnr/final.tcl
