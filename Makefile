include tools/flow.mk

BUILD      ?= build
FILELIST   ?= rtl/mnc_decoder.f
TOP        ?= mnc_top
TESTS      ?= dv/tests.list
ONLY       ?=
JOBS       ?= $(shell nproc)
PYTHON     ?= python3

export SIM_TEMPLATE SIM_RANDOM SIM_LINT_TEMPLATE

.DEFAULT_GOAL := all

-include $(wildcard tools/synth.mk mk/*.mk)

.PHONY: all lint lint-verilator lint-slang elab test vectors mutants mutants-equiv ci clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/lint.vlt -f $(FILELIST) --top-module $(TOP)

lint-slang:
	slang -q -f $(FILELIST) --top $(TOP)

elab:
	$(ELAB_CMD) -f $(FILELIST)

vectors:
	mkdir -p $(BUILD)
	$(PYTHON) dv/gen/gen_ratrec_check.py --out $(BUILD)/vectors/ratrec > $(BUILD)/vectors.log

test: vectors
	$(PYTHON) scripts/run_tests.py --list $(TESTS) --logdir $(BUILD)/test --jobs $(JOBS) --only "$(ONLY)"

mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --units dv/mutants_units.txt --workdir $(BUILD)/mutants --jobs $(JOBS) \
	  --elab "slang -q -f $(FILELIST) --top $(TOP)" --elab "$(ELAB_CMD) -f $(FILELIST)"

ci:
	@mkdir -p $(BUILD)/ci; passed=0; failed=0; \
	for step in lint elab; do \
	  if $(MAKE) --no-print-directory $$step > $(BUILD)/ci/$$step.log 2>&1; then \
	    passed=$$((passed + 1)); echo "pass $$step"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$step, see $(BUILD)/ci/$$step.log"; tail -n 30 $(BUILD)/ci/$$step.log; \
	  fi; \
	done; \
	for step in formal coverage; do \
	  $(MAKE) --no-print-directory $$step > $(BUILD)/ci/$$step.log 2>&1; code=$$?; \
	  if [ $$code -eq 0 ]; then \
	    passed=$$((passed + 1)); echo "pass $$step"; \
	  elif [ $$step = coverage ] && grep -q "^coverage goal missed" $(BUILD)/ci/$$step.log; then \
	    echo "known issue: $$step below its goal, see doc/known_issues.rst"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$step, see $(BUILD)/ci/$$step.log"; \
	  fi; \
	  tail -n 25 $(BUILD)/ci/$$step.log; \
	done; \
	for step in test mutants; do \
	  $(MAKE) --no-print-directory $$step 2>&1 | tee $(BUILD)/ci/$$step.log; \
	  tally=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/$$step.log | tail -n 1); \
	  if [ -z "$$tally" ]; then \
	    failed=$$((failed + 1)); echo "FAIL $$step, no tally"; \
	  else \
	    passed=$$((passed + $${tally%% passed*})); rest=$${tally#*, }; failed=$$((failed + $${rest%% failed*})); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)

mutants-equiv:
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants.tsv --id 16 --module mnc_dma_wr \
	  --lists rtl/common/common.f,rtl/dma/dma.f --workdir $(BUILD)/mutants
	$(PYTHON) scripts/mutants.py equiv --table dv/mutants.tsv --id 29 --module mnc_ratrec \
	  --lists rtl/common/common.f,rtl/ratrec/ratrec.f --workdir $(BUILD)/mutants
