# synthesis and timing, included by the Makefile

SYNTH_DIR      ?= $(BUILD)/synth
SYNTH_TOP      ?= mnc_top
SYNTH_LISTS    ?= $(FILELIST) rtl/common/macros.f
SYNTH_KEEP     ?= mnc_regs mnc_fault mnc_dma mnc_ratrec mnc_sched mnc_dec mnc_crc mnc_crc_check
SYNTH_PARAMS   ?=
SYNTH_THREADS  ?= $(JOBS)
SYNTH_MEM_MAX_BITS ?= 65536
SYNTH_SDC      ?= syn/mnc.sdc
IHP_LIBS_REF   ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_MACROS   ?= RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist \
                  RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist \
                  RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
                  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist
SYNTH_LIBS     ?= $(IHP_LIBS_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                  $(foreach m,$(SYNTH_MACROS),$(IHP_LIBS_REF)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
SYNTH_LEFS     ?= $(IHP_LIBS_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
                  $(IHP_LIBS_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
                  $(foreach m,$(SYNTH_MACROS),$(IHP_LIBS_REF)/sg13g2_sram/lef/$(m).lef)

.PHONY: synth synth-codec

# the codec build keeps its encode units as well, so its summary splits them out
SYNTH_CODEC_DIR  ?= $(BUILD)/synth_codec
SYNTH_CODEC_KEEP ?= $(SYNTH_KEEP) mnc_crc_attach mnc_enc mnc_ratmatch mnc_fault_enc

synth:
	mkdir -p $(SYNTH_DIR)
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(SYNTH_SDC)" \
	SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_THREADS="$(SYNTH_THREADS)" SYNTH_MEM_MAX_BITS="$(SYNTH_MEM_MAX_BITS)" TMPDIR=/tmp \
	  gatesyn tools/synth.tcl $(SYNTH_DIR) $(SYNTH_TOP) $(SYNTH_LISTS) -- $(SYNTH_KEEP) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	cat $(SYNTH_DIR)/results.rpt
	$(PYTHON) tools/synth_summary.py $(SYNTH_DIR) $(SYNTH_TOP) > $(SYNTH_DIR)/summary.txt
	cat $(SYNTH_DIR)/summary.txt

synth-codec:
	$(MAKE) --no-print-directory synth FILELIST=$(CODEC_FILELIST) SYNTH_TOP=$(CODEC_TOP) \
	  SYNTH_DIR=$(SYNTH_CODEC_DIR) SYNTH_KEEP="$(SYNTH_CODEC_KEEP)"
