# triplicated flops survive synthesis, proved by equivalence against the RTL

# mnc_fault reads with combinational loops in Yosys, which leave eqy one
# partition with the copies inside it, so the default is the small wrapper
TMR_TOP ?= mnc_tmr_probe
TMR_FILES ?= -f formal/tmr/probe.f
TMR_DIR ?= $(or $(BUILD),build)/formal_tmr/$(TMR_TOP)
TMR_YOSYS ?= TMPDIR=/tmp yosys
TMR_EQY ?= TMPDIR=/tmp eqy
TMR_JOBS ?= $(JOBS)
# the proof holds only while each copy is a partition of its own
TMR_SPLIT = for copy in 0 1 2; do \
	  awk '{ print $$2 }' $(1) | grep -q "u_copy$$copy\.value_q" || \
	  { echo "FAIL formal-tmr $(TMR_TOP), copy $$copy has no partition of its own"; exit 1; }; \
	done
TMR_FILL = sed -e 's|@TOP@|$(TMR_TOP)|g' -e 's|@FILES@|$(TMR_FILES)|g' -e 's|@NETLIST@|$(TMR_DIR)/$(1).v|g'

.PHONY: formal-tmr formal-tmr-merged

# kept copies, and the same unit flattened with no kept hierarchy
$(TMR_DIR)/kept.v $(TMR_DIR)/merged.v: $(TMR_DIR)/%.v: formal/tmr/synth_%.ys
	mkdir -p $(TMR_DIR)
	$(call TMR_FILL,$*) formal/tmr/synth_$*.ys > $(TMR_DIR)/synth_$*.ys
	$(TMR_YOSYS) -q -l $(TMR_DIR)/synth_$*.log $(TMR_DIR)/synth_$*.ys > /dev/null

# the kept netlist must prove equal with every copy matched by name
formal-tmr: $(TMR_DIR)/kept.v
	$(call TMR_FILL,kept) formal/tmr/tmr.eqy > $(TMR_DIR)/kept.eqy
	$(TMR_EQY) -f -j $(TMR_JOBS) -d $(TMR_DIR)/kept $(TMR_DIR)/kept.eqy > $(TMR_DIR)/kept.log 2>&1 || { tail -n 30 $(TMR_DIR)/kept.log; exit 1; }
	test -f $(TMR_DIR)/kept/PASS
	$(call TMR_SPLIT,$(TMR_DIR)/kept/partition.list)
	@echo "PASS formal-tmr $(TMR_TOP)"

# a netlist with the copies merged must fail the same run
formal-tmr-merged: $(TMR_DIR)/merged.v
	$(call TMR_FILL,merged) formal/tmr/tmr.eqy > $(TMR_DIR)/merged.eqy
	if $(TMR_EQY) -f -j $(TMR_JOBS) -d $(TMR_DIR)/merged $(TMR_DIR)/merged.eqy > $(TMR_DIR)/merged.log 2>&1; then \
	  echo "FAIL formal-tmr-merged $(TMR_TOP), the merged netlist passed"; exit 1; fi
	test -f $(TMR_DIR)/merged/FAIL
	grep -q 'Failed to prove equivalence of partition .*u_copy' $(TMR_DIR)/merged.log
	@echo "PASS formal-tmr-merged $(TMR_TOP), the merged netlist fails"
