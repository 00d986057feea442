# equivalence of a synthesized mutant with the original RTL, included by the Makefile

EQUIV_THREADS  ?= $(JOBS)
EQUIV_WALL     ?= 1200
EQUIV_TEMPLATE ?= tools/equiv.sh {folder} {module} {gold} {gate}
EQUIV_ENV      = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" EQUIV_THREADS="$(EQUIV_THREADS)" \
                 EQUIV_WALL="$(EQUIV_WALL)" EQUIV_TEMPLATE="$(EQUIV_TEMPLATE)" \
                 SYNTH_MEMORY_MAX_BITS="$(SYNTH_MEM_MAX_BITS)"
include tools/netlist.mk

# equivalence of each unit's netlist with its RTL in the 96-lane configuration
EQUIV_UNITS       ?= mnc_regs mnc_fault mnc_dma mnc_ratrec mnc_sched mnc_crc mnc_dec mnc_crc_attach mnc_enc mnc_ratmatch
EQUIV_CODEC_UNITS ?= mnc_crc_attach mnc_enc mnc_ratmatch
EQUIV_UNIT        ?= mnc_crc
EQUIV_CFG         ?= mnc_pkg::MncCfgZMax96
EQUIV_CODEC_CFG   ?= mnc_pkg::MncCfgCodec96
EQUIV_RTL_ROOT    ?= $(CURDIR)
EQUIV_UNIT_LIST   ?= $(abspath $(BUILD))/equiv/units.f
EQUIV_NETLIST     ?= synth
EQUIV_NET_TOP     ?= $(EQUIV_UNIT)
EQUIV_HINTS       ?=
EQUIV_RESET       ?=
EQUIV_RUN         ?= $(if $(filter synth,$(EQUIV_NETLIST)),synth,given)
EQUIV_UNIT_DIR    ?= $(abspath $(BUILD))/equiv/$(EQUIV_RUN)/$(EQUIV_UNIT)
EQUIV_PNR_DIR     ?= $(abspath $(BUILD))/pnr
equiv_unit_cfg     = $(if $(filter $(EQUIV_UNIT),$(EQUIV_CODEC_UNITS)),$(EQUIV_CODEC_CFG),$(EQUIV_CFG))

.PHONY: equiv-unit equiv-units equiv-routed equiv-routed-hints equiv-layout-stages

equiv-unit:
	mkdir -p $(dir $(EQUIV_UNIT_LIST))
	printf -- '-f %s\n' $(CODEC_FILELIST) rtl/common/macros.f > $(EQUIV_UNIT_LIST)
	$(EQUIV_ENV) EQUIV_CFG="$(equiv_unit_cfg)" EQUIV_RTL_ROOT="$(EQUIV_RTL_ROOT)" EQUIV_RESET="$(EQUIV_RESET)" \
	  tools/equiv_unit.sh $(EQUIV_UNIT_DIR) $(EQUIV_UNIT) $(EQUIV_UNIT_LIST) $(EQUIV_NETLIST) \
	  $(EQUIV_NET_TOP) $(EQUIV_HINTS)

# every unit, one after another, with a line of result each; any unit without exit 0 fails the target
equiv-units:
	mkdir -p $(abspath $(BUILD))/equiv/$(EQUIV_RUN)
	failed=; for unit in $(EQUIV_UNITS); do \
	  log=$(abspath $(BUILD))/equiv/$(EQUIV_RUN)/$$unit.log; \
	  netlist=$(if $(filter synth,$(EQUIV_NETLIST)),synth,$(EQUIV_PNR_DIR)/$$unit/results/ihp-sg13g2/$$unit/base/6_final.v); \
	  if [ $$netlist != synth ] && [ ! -s $$netlist ]; then \
	    echo "$$unit: no netlist $$netlist"; failed="$$failed $$unit"; continue; \
	  fi; \
	  : > $$log; hints=; if [ -n "$(EQUIV_WITH_STAGES)" ]; then \
	    $(MAKE) --no-print-directory equiv-layout-stages EQUIV_UNIT=$$unit >> $$log 2>&1 \
	    || { echo "$$unit: the layout synthesis was not repeated exactly"; failed="$$failed $$unit"; continue; }; \
	    hints=$(abspath $(BUILD))/equiv/layout_synth/$$unit/stages; \
	  fi; \
	  $(MAKE) --no-print-directory equiv-unit EQUIV_UNIT=$$unit EQUIV_NETLIST=$$netlist EQUIV_HINTS=$$hints >> $$log 2>&1; status=$$?; \
	  echo "$$unit: exit $$status, $$(grep -h 'eqcheck exit' $$log)"; \
	  test $$status -eq 0 || failed="$$failed $$unit"; \
	done; test -z "$$failed" || { echo "not proved:$$failed"; exit 1; }

# The layout flow's synthesis writes no stages, so it is run again below EQUIV_RTL_ROOT with the
# same script, constraints and parameter, and the netlist must come out byte for byte the same.
EQUIV_LAYOUT_SDC   ?= syn/pnr/unit.sdc
EQUIV_LAYOUT_LISTS ?= $(if $(filter $(EQUIV_UNIT),$(EQUIV_CODEC_UNITS)),$(CODEC_FILELIST),$(ZMAX96_FILELIST)) rtl/common/macros.f
EQUIV_STAGES_DIR   ?= $(abspath $(BUILD))/equiv/layout_synth/$(EQUIV_UNIT)

equiv-layout-stages:
	rm -rf $(EQUIV_STAGES_DIR) && mkdir -p $(EQUIV_STAGES_DIR)
	cd $(EQUIV_RTL_ROOT) && SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(EQUIV_LAYOUT_SDC)" \
	SYNTH_PARAMS="Cfg=$(equiv_unit_cfg)" SYNTH_THREADS="$(EQUIV_THREADS)" SYNTH_MEM_MAX_BITS="$(SYNTH_MEM_MAX_BITS)" \
	SYNTH_STAGES=$(EQUIV_STAGES_DIR)/stages TMPDIR=/tmp \
	  gatesyn $(CURDIR)/tools/synth.tcl $(EQUIV_STAGES_DIR) $(EQUIV_UNIT) $(EQUIV_LAYOUT_LISTS) \
	  > $(EQUIV_STAGES_DIR)/synth.log 2>&1 || { tail -n 30 $(EQUIV_STAGES_DIR)/synth.log; exit 1; }
	cmp $(EQUIV_STAGES_DIR)/$(EQUIV_UNIT).v $(EQUIV_PNR_DIR)/$(EQUIV_UNIT)/synth/$(EQUIV_UNIT).v

# the routed netlists of the layout flow, in the results folders that it leaves
equiv-routed:
	$(MAKE) --no-print-directory equiv-units EQUIV_NETLIST=routed EQUIV_RUN=routed

# the same with the stages of a repeated layout synthesis as hints
equiv-routed-hints:
	$(MAKE) --no-print-directory equiv-units EQUIV_NETLIST=routed EQUIV_RUN=routed_hints EQUIV_WITH_STAGES=1
