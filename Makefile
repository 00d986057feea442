include tools/flow.mk

BUILD      ?= build
FILELIST   ?= rtl/mnc_decoder.f
TOP        ?= mnc_top
TESTS      ?= dv/tests.list
ONLY       ?=
TEST_TIMES ?= dv/tests.times
UPSETS_DIVIDE ?= 1
# set to run the CI share of the list (no noci tests, ci:N upsets)
CI_SHARE   ?=
JOBS       ?= $(shell nproc)
PYTHON     ?= python3

# the 96-lane build that the layout flow runs
ZMAX96_FILELIST ?= rtl/mnc_decoder96.f
ZMAX96_TOP      ?= mnc_top_zmax96

# the codec build, and its encode units on their own
CODEC_FILELIST ?= rtl/mnc_codec.f
CODEC_TOP      ?= mnc_top_codec
CODEC_UNITS    ?= dv/unit/enc/lint.f:mnc_enc dv/unit/ratmatch/lint.f:mnc_ratmatch dv/unit/crcattach/lint.f:mnc_crc_attach

export SIM_TEMPLATE SIM_RANDOM SIM_LINT_TEMPLATE

.DEFAULT_GOAL := all

-include $(wildcard tools/synth.mk tools/pnr.mk mk/*.mk)
include tools/equiv.mk

.PHONY: all lint lint-verilator lint-slang lint-zmax96 lint-codec lint-codec-units lint-macros elab elab-build elab-zmax96 elab-codec test test-times campaigns vectors mutants mutants-equiv $(addprefix mutants-equiv-,$(EQUIV_ROWS)) ci clean

all: lint elab test

lint: lint-verilator lint-slang lint-zmax96 lint-codec lint-codec-units lint-macros

lint-verilator:
	verilator --lint-only -Wall rtl/lint.vlt -f $(FILELIST) --top-module $(TOP)

lint-slang:
	slang -q -f $(FILELIST) --top $(TOP)

lint-zmax96:
	$(MAKE) --no-print-directory lint-verilator lint-slang FILELIST=$(ZMAX96_FILELIST) TOP=$(ZMAX96_TOP)

elab: elab-build elab-zmax96 elab-codec

elab-build:
	$(ELAB_CMD) -f $(FILELIST)

elab-zmax96:
	$(MAKE) --no-print-directory elab-build FILELIST=$(ZMAX96_FILELIST) TOP=$(ZMAX96_TOP)

lint-codec:
	$(MAKE) --no-print-directory lint-verilator lint-slang FILELIST=$(CODEC_FILELIST) TOP=$(CODEC_TOP)

lint-codec-units:
	@set -e; for unit in $(CODEC_UNITS); do \
	  $(MAKE) --no-print-directory lint-verilator lint-slang FILELIST=$${unit%%:*} TOP=$${unit##*:}; \
	done

elab-codec:
	$(MAKE) --no-print-directory elab-build FILELIST=$(CODEC_FILELIST) TOP=$(CODEC_TOP)

export PDK_ROOT ?= /opt/pdk

# the builds as synthesis and layout read them, with the RAM wrappers on the kit's SRAM models.
# One model sets a time scale, so slang is given one for every other file.
SRAM_MODEL_DIR ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODELS     = $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_*.v)
lint_macros     = @echo "slang -f $(1) -f rtl/common/macros.f --top $(2) $(3)"; \
                  slang -q --timescale 1ns/1ps -f $(1) -f rtl/common/macros.f $(SRAM_MODELS) --top $(2) $(3)

lint-macros:
	@test -n "$(SRAM_MODELS)" || { echo "no SRAM models in $(SRAM_MODEL_DIR)"; exit 1; }
	$(call lint_macros,$(FILELIST),$(TOP))
	$(call lint_macros,$(ZMAX96_FILELIST),$(ZMAX96_TOP))
	$(call lint_macros,$(CODEC_FILELIST),$(CODEC_TOP))
	$(call lint_macros,$(CODEC_FILELIST),mnc_top,-G Cfg=mnc_pkg::MncCfgCodec96)

vectors:
	mkdir -p $(BUILD)
	$(PYTHON) dv/gen/gen_ratrec_check.py --out $(BUILD)/vectors/ratrec > $(BUILD)/vectors.log

test: vectors
	$(PYTHON) scripts/run_tests.py --list $(TESTS) --logdir $(BUILD)/test --jobs $(JOBS) --only "$(ONLY)" \
	  --times $(TEST_TIMES) --upsets-divide $(UPSETS_DIVIDE) $(if $(CI_SHARE),--ci --mutants dv/mutants.tsv)

# the upset campaigns alone, with every upset that the list gives them
campaigns: vectors
	$(PYTHON) scripts/run_tests.py --list $(TESTS) --logdir $(BUILD)/campaigns --jobs $(JOBS) --only "$(ONLY)" \
	  --times $(TEST_TIMES) --campaigns

# enter the CPU times of the last test run into the start order table
test-times:
	$(PYTHON) scripts/run_tests.py --merge $(BUILD)/test/times.txt --times $(TEST_TIMES)

mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --units dv/mutants_units.txt --workdir $(BUILD)/mutants --jobs $(JOBS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS)) \
	  --elab "slang -q -f $(FILELIST) --top $(TOP)" --elab "$(ELAB_CMD) -f $(FILELIST)"

# coverage and the tests share the cores, with lint, elab and formal one after another beside them.
# The mutants start once these have ended, because each of their runs has a wall-clock limit.
# A step without its verdict fails, and the noci and ci:N flags of the test list set the CI share.
CI_SIDE ?= lint elab formal
CI_UPSETS_DIVIDE ?= 2
CI_COVERAGE ?= coverage-ci
CI_COV_JOBS ?= $(JOBS)

# the test inputs are written once here, because the tests and the coverage step would both write them
ci:
	@mkdir -p $(BUILD)/ci; rm -f $(BUILD)/ci/*.status; passed=0; failed=0; \
	if ! $(MAKE) --no-print-directory vectors; then echo "FAIL vectors"; echo "0 passed, 1 failed"; exit 1; fi; \
	( for step in $(CI_SIDE); do \
	    start=$$(date +%s); \
	    $(MAKE) --no-print-directory $$step > $(BUILD)/ci/$$step.log 2>&1; code=$$?; \
	    echo "$$code $$(( $$(date +%s) - start ))" > $(BUILD)/ci/$$step.status; \
	  done ) & side=$$!; \
	( start=$$(date +%s); \
	  $(MAKE) --no-print-directory -o vectors $(CI_COVERAGE) COV_CI_JOBS=$(CI_COV_JOBS) > $(BUILD)/ci/coverage.log 2>&1; code=$$?; \
	  echo "$$code $$(( $$(date +%s) - start ))" > $(BUILD)/ci/coverage.status ) & coverage=$$!; \
	tally() { \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/$$1.log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    failed=$$((failed + 1)); echo "FAIL $$1, no tally"; \
	  else \
	    passed=$$((passed + $${line%% passed*})); rest=$${line#*, }; failed=$$((failed + $${rest%% failed*})); \
	  fi; \
	}; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -o vectors test UPSETS_DIVIDE=$(CI_UPSETS_DIVIDE) CI_SHARE=1 2>&1 | tee $(BUILD)/ci/test.log; \
	tally test; echo "test took $$(( $$(date +%s) - start )) s"; \
	wait $$coverage; wait $$side; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory mutants SIM_CACHE= 2>&1 | tee $(BUILD)/ci/mutants.log; \
	tally mutants; echo "mutants took $$(( $$(date +%s) - start )) s"; \
	for step in coverage $(CI_SIDE); do \
	  status=$$(cat $(BUILD)/ci/$$step.status 2>/dev/null); \
	  if [ "$${status%% *}" = 0 ]; then \
	    passed=$$((passed + 1)); echo "pass $$step, $${status#* } s"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$step, see $(BUILD)/ci/$$step.log"; tail -n 30 $(BUILD)/ci/$$step.log; \
	  fi; \
	  if [ "$${status%% *}" = 0 ] && { [ $$step = formal ] || [ $$step = coverage ]; }; then tail -n 20 $(BUILD)/ci/$$step.log; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)

EQUIV_ROWS ?= 16 29 51 59

mutants-equiv: $(addprefix mutants-equiv-,$(EQUIV_ROWS))

mutants-equiv-16:
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants.tsv --id 16 --module mnc_dma_wr \
	  --lists rtl/common/common.f,rtl/dma/dma.f --workdir $(BUILD)/mutants --checker yosys --cut mnc_ram_1r1w

mutants-equiv-29:
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants.tsv --id 29 --module mnc_ratrec_buf --within mnc_ratrec.u_buf \
	  --lists rtl/common/common.f,rtl/ratrec/ratrec.f --workdir $(BUILD)/mutants --checker yosys --cut mnc_ram_1r1w

mutants-equiv-51:
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants.tsv --id 51 --module mnc_ratrec_fifo \
	  --lists rtl/common/common.f,rtl/ratrec/ratrec.f --workdir $(BUILD)/mutants --nomatch 'u_ptr.*' --nomatch ptr_d

mutants-equiv-59:
	$(EQUIV_ENV) $(PYTHON) scripts/mutants.py equiv --table dv/mutants.tsv --id 59 --module mnc_fault \
	  --lists rtl/common/common.f,rtl/fault/fault.f --workdir $(BUILD)/mutants --checker netlist
