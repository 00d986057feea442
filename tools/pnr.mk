# layout flow, one unit at a time, included by the Makefile

PNR_DIR          ?= $(abspath $(BUILD))/pnr
PNR_UNITS        ?= mnc_crc mnc_sched mnc_regs mnc_crc_attach mnc_ratmatch mnc_enc mnc_fault \
                    mnc_ratrec mnc_dma mnc_dec
PNR_CODEC_UNITS  ?= mnc_crc_attach mnc_enc mnc_ratmatch
PNR_UNIT         ?= mnc_crc
PNR_CONFIG       ?= $(abspath syn/pnr/config.mk)
PNR_SDC          ?= syn/pnr/unit.sdc
PNR_TARGET       ?= finish
PNR_CORES        ?= $(JOBS)
FLOW_HOME        ?= /opt/orfs/flow

# the encode units take the codec build at 96 lanes, the others the decode-only one
pnr_codec      = $(filter $(PNR_UNIT),$(PNR_CODEC_UNITS))
PNR_UNIT_DIR   = $(PNR_DIR)/$(PNR_UNIT)
PNR_UNIT_CFG   = $(if $(pnr_codec),mnc_pkg::MncCfgCodec96,mnc_pkg::MncCfgZMax96)
PNR_UNIT_LISTS = $(if $(pnr_codec),$(CODEC_FILELIST),$(ZMAX96_FILELIST)) rtl/common/macros.f
PNR_NETLIST    = $(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v
PNR_RESULTS    = $(PNR_UNIT_DIR)/results/ihp-sg13g2/$(PNR_UNIT)/base

.PHONY: pnr pnr-unit pnr-synth pnr-report

# every unit is run, and the target fails at the end if one of them did
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-report || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# gatesyn writes the unit's netlist, the stock flow then starts from it on laypnr
pnr-synth:
	mkdir -p $(PNR_UNIT_DIR)/synth
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(PNR_SDC)" \
	SYNTH_PARAMS="Cfg=$(PNR_UNIT_CFG)" SYNTH_THREADS="$(PNR_CORES)" \
	SYNTH_MEM_MAX_BITS="$(SYNTH_MEM_MAX_BITS)" TMPDIR=/tmp \
	  gatesyn tools/synth.tcl $(PNR_UNIT_DIR)/synth $(PNR_UNIT) $(PNR_UNIT_LISTS) \
	  > $(PNR_UNIT_DIR)/synth/synth.log 2>&1 || { tail -n 40 $(PNR_UNIT_DIR)/synth/synth.log; exit 1; }
	cat $(PNR_UNIT_DIR)/synth/results.rpt

pnr-unit: pnr-synth
	$(MAKE) -C $(PNR_UNIT_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$(PNR_UNIT) \
	  WORK_HOME=$(PNR_UNIT_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) $(PNR_TARGET) \
	  > $(PNR_UNIT_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_UNIT_DIR)/flow.log; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR) $(PNR_UNIT)

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR) $(PNR_UNITS)
