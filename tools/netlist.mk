# netlist simulation of the 96-lane build, included by tools/equiv.mk

NETLIST_DIR     ?= $(abspath $(BUILD))/netlist
NETLIST_TOP     ?= $(ZMAX96_TOP)
NETLIST_LISTS   ?= $(ZMAX96_FILELIST) rtl/common/macros.f
NETLIST_THREADS ?= $(JOBS)

.PHONY: netlist-synth

netlist-synth:
	mkdir -p $(NETLIST_DIR)/synth
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(SYNTH_SDC)" \
	SYNTH_PARAMS="" SYNTH_THREADS="$(NETLIST_THREADS)" SYNTH_MEM_MAX_BITS="$(SYNTH_MEM_MAX_BITS)" TMPDIR=/tmp \
	  gatesyn tools/synth.tcl $(NETLIST_DIR)/synth $(NETLIST_TOP) $(NETLIST_LISTS) \
	  > $(NETLIST_DIR)/synth/synth.log 2>&1 || { tail -n 40 $(NETLIST_DIR)/synth/synth.log; exit 1; }
	cat $(NETLIST_DIR)/synth/results.rpt

# simulation of a netlist in four states from x, with the kit's cell and SRAM models and no delays
NETLIST_FILE    ?= $(NETLIST_DIR)/synth/$(NETLIST_TOP).v
NETLIST_TB      ?= dv/tb/tb_netlist.f
NETLIST_TEST    ?= smoke
NETLIST_SEED    ?= 1
NETLIST_RUN     ?= $(NETLIST_DIR)/$(NETLIST_TEST)
NETLIST_CACHE   ?= $(NETLIST_DIR)/sim_cache
NETLIST_SRAMS   ?= $(addsuffix .v,$(SYNTH_MACROS)) RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                   RM_IHPSG13_2P_core_behavioral_ideal.v RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
NETLIST_MODELS  ?= $(addprefix $(IHP_LIBS_REF)/sg13g2_stdcell/verilog/,sg13g2_udp.v sg13g2_stdcell.v) \
                   $(addprefix $(IHP_LIBS_REF)/sg13g2_sram/verilog/,$(NETLIST_SRAMS))
NETLIST_SIM     ?= poppy sim -f $(NETLIST_TB) $(NETLIST_FILE) $(addprefix -v ,$(NETLIST_MODELS)) \
                   +define+FUNCTIONAL -nospecify --timescale 1ns/10ps --top tb_netlist \
                   --seed $(NETLIST_SEED) --stop-after-errors 1 --cache $(NETLIST_CACHE)

.PHONY: netlist-test netlist-reset-x

# the log must end with the test's own verdict, so a crash or a cut run fails as well
netlist-test:
	mkdir -p $(NETLIST_RUN)
	test -s $(NETLIST_FILE) || { echo "no netlist $(NETLIST_FILE)"; exit 1; }
	start=$$(date +%s); \
	$(NETLIST_SIM) +test=$(NETLIST_TEST) > $(NETLIST_RUN)/sim.log 2>&1; status=$$?; \
	echo "simulator exit $$status after $$(( $$(date +%s) - start )) s" >> $(NETLIST_RUN)/sim.log; \
	tail -n 12 $(NETLIST_RUN)/sim.log; \
	test $$status -eq 0 && grep -q "^PASS $(NETLIST_TEST)$$" $(NETLIST_RUN)/sim.log

netlist-reset-x:
	$(MAKE) --no-print-directory netlist-test NETLIST_TEST=reset_x
