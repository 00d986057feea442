# proofs with SymbiYosys

FORMAL_LIST ?= formal/proofs.list

.PHONY: formal

formal:
	$(PYTHON) formal/run_proofs.py --list $(FORMAL_LIST) --workdir $(BUILD)/formal/proofs --only "$(ONLY)"
