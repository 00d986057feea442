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
EQUIV_RUN         ?= $(if $(filter synth,$(EQUIV_NETLIST)),synth,given)
EQUIV_UNIT_DIR    ?= $(abspath $(BUILD))/equiv/$(EQUIV_RUN)/$(EQUIV_UNIT)
EQUIV_PNR_DIR     ?= $(abspath $(BUILD))/pnr
equiv_unit_cfg     = $(if $(filter $(EQUIV_UNIT),$(EQUIV_CODEC_UNITS)),$(EQUIV_CODEC_CFG),$(EQUIV_CFG))

.PHONY: equiv-unit equiv-units equiv-routed

equiv-unit:
	mkdir -p $(dir $(EQUIV_UNIT_LIST))
	printf -- '-f %s\n' $(CODEC_FILELIST) rtl/common/macros.f > $(EQUIV_UNIT_LIST)
	$(EQUIV_ENV) EQUIV_CFG="$(equiv_unit_cfg)" EQUIV_RTL_ROOT="$(EQUIV_RTL_ROOT)" \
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
	  $(MAKE) --no-print-directory equiv-unit EQUIV_UNIT=$$unit EQUIV_NETLIST=$$netlist > $$log 2>&1; status=$$?; \
	  echo "$$unit: exit $$status, $$(grep -h 'eqcheck exit' $$log)"; \
	  test $$status -eq 0 || failed="$$failed $$unit"; \
	done; test -z "$$failed" || { echo "not proved:$$failed"; exit 1; }

# the routed netlists of the layout flow, in the results folders that it leaves
equiv-routed:
	$(MAKE) --no-print-directory equiv-units EQUIV_NETLIST=routed EQUIV_RUN=routed
