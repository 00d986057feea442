# proofs with SymbiYosys

FORMAL_LIST ?= formal/proofs.list
FORMAL_LONG_LIST ?= formal/proofs_long.list

.PHONY: formal formal-long

formal:
	$(PYTHON) formal/run_proofs.py --list $(FORMAL_LIST) --workdir $(BUILD)/formal/proofs --only "$(ONLY)"

# proofs that repeat a CI proof by another engine and take too long for CI
formal-long:
	$(PYTHON) formal/run_proofs.py --list $(FORMAL_LONG_LIST) --workdir $(BUILD)/formal/proofs_long --only "$(ONLY)"
