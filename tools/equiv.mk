# equivalence of a synthesized mutant with the original RTL, included by the Makefile

EQUIV_THREADS  ?= $(JOBS)
EQUIV_WALL     ?= 1200
EQUIV_TEMPLATE ?= tools/equiv.sh {folder} {module} {gold} {gate}
EQUIV_ENV      = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" EQUIV_THREADS="$(EQUIV_THREADS)" \
                 EQUIV_WALL="$(EQUIV_WALL)" EQUIV_TEMPLATE="$(EQUIV_TEMPLATE)" \
                 SYNTH_MEMORY_MAX_BITS="$(SYNTH_MEM_MAX_BITS)"
include tools/netlist.mk

# equivalence of each unit's netlist with its RTL in the 96-lane configuration
EQUIV_UNITS     ?= mnc_regs mnc_fault mnc_dma mnc_ratrec mnc_sched mnc_crc mnc_dec mnc_crc_attach mnc_enc mnc_ratmatch
EQUIV_UNIT      ?= mnc_crc
EQUIV_CFG       ?= mnc_pkg::MncCfgZMax96
EQUIV_UNIT_LIST ?= $(abspath $(BUILD))/equiv/units.f
EQUIV_NETLIST   ?= synth
EQUIV_NET_TOP   ?= $(EQUIV_UNIT)
EQUIV_HINTS     ?=
EQUIV_UNIT_DIR  ?= $(abspath $(BUILD))/equiv/$(EQUIV_UNIT)$(if $(filter synth,$(EQUIV_NETLIST)),,_given)

.PHONY: equiv-unit equiv-units

equiv-unit:
	mkdir -p $(dir $(EQUIV_UNIT_LIST))
	printf -- '-f %s\n' $(CODEC_FILELIST) rtl/common/macros.f > $(EQUIV_UNIT_LIST)
	$(EQUIV_ENV) EQUIV_CFG="$(EQUIV_CFG)" tools/equiv_unit.sh $(EQUIV_UNIT_DIR) $(EQUIV_UNIT) \
	  $(EQUIV_UNIT_LIST) $(EQUIV_NETLIST) $(EQUIV_NET_TOP) $(EQUIV_HINTS)

# every unit, one after another, with a line of result each; any unit without exit 0 fails the target
equiv-units:
	failed=; for unit in $(EQUIV_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit EQUIV_UNIT=$$unit > $(abspath $(BUILD))/equiv/$$unit.log 2>&1; status=$$?; \
	  echo "$$unit: exit $$status, $$(grep -h 'eqcheck exit' $(abspath $(BUILD))/equiv/$$unit.log)"; \
	  test $$status -eq 0 || failed="$$failed $$unit"; \
	done; test -z "$$failed" || { echo "not proved:$$failed"; exit 1; }
