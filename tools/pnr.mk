# layout flow of the 96-lane build, included by the Makefile

PNR_DIR     ?= $(abspath $(BUILD))/pnr
PNR_TOP     ?= $(ZMAX96_TOP)
PNR_LISTS   ?= $(ZMAX96_FILELIST) rtl/common/macros.f
PNR_CONFIG  ?= $(abspath syn/pnr/config.mk)
PNR_TARGET  ?= finish
PNR_CORES   ?= $(JOBS)
FLOW_HOME   ?= /opt/orfs/flow

.PHONY: pnr pnr-synth

# gatesyn writes the netlist, the stock flow then starts from it on laypnr
pnr-synth:
	mkdir -p $(PNR_DIR)/synth
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(SYNTH_SDC)" \
	SYNTH_PARAMS="" SYNTH_THREADS="$(PNR_CORES)" SYNTH_MEM_MAX_BITS="$(SYNTH_MEM_MAX_BITS)" TMPDIR=/tmp \
	  gatesyn tools/synth.tcl $(PNR_DIR)/synth $(PNR_TOP) $(PNR_LISTS) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -n 40 $(PNR_DIR)/synth/synth.log; exit 1; }
	cat $(PNR_DIR)/synth/results.rpt

pnr: pnr-synth
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(PNR_DIR)/flow OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/$(PNR_TOP).v $(PNR_TARGET) \
	  > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	tail -n 40 $(PNR_DIR)/flow.log
