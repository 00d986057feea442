# triplicated flops survive synthesis, proved by equivalence against the RTL

# the one-register wrapper, the job-control controllers and job control whole
TMR_UNITS ?= mnc_tmr_probe mnc_fault_wdog mnc_fault_log mnc_fault_stats mnc_fault_dispatch mnc_fault_ports mnc_fault_enc mnc_fault
TMR_UNIT_FILES ?= -f rtl/common/common.f -f rtl/fault/fault.f

# the encode sequencer is read with the codec build's file list
TMR_CODEC_UNITS ?= mnc_fault_enc
TMR_CODEC_FILES ?= -f rtl/mnc_codec.f

TMR_TOP ?= mnc_tmr_probe
TMR_FILES ?= $(if $(filter mnc_tmr_probe,$(TMR_TOP)),-f formal/tmr/probe.f,$(if $(filter $(TMR_CODEC_UNITS),$(TMR_TOP)),$(TMR_CODEC_FILES),$(TMR_UNIT_FILES)))
TMR_DIR ?= $(or $(BUILD),build)/formal_tmr/$(TMR_TOP)
TMR_YOSYS ?= TMPDIR=/tmp yosys
TMR_EQY ?= TMPDIR=/tmp eqy
TMR_JOBS ?= $(JOBS)
# the proof holds only while every copy of every register is a partition of its own
TMR_SPLIT = awk -v top=$(TMR_TOP) ' \
	  FILENAME ~ /matched/ && $$2 ~ /u_copy[0-2]\.value_q/ { name = $$2; sub(/\.value_q.*/, "", name); copies[name] = 1 } \
	  FILENAME ~ /partition/ { \
	    for (first = 1; first <= NF && $$first != ":"; first++); \
	    name = $$(first + 1); sub(/\.value_q.*/, "", name); alone = name ~ /u_copy[0-2]$$/; \
	    for (i = first + 1; i <= NF; i++) if (index($$i, name ".value_q") != 1) alone = 0; \
	    if (alone) own[name] = 1 } \
	  END { \
	    for (name in copies) { total++; if (!(name in own)) { print "FAIL formal-tmr " top ", " name " has no partition of its own"; bad = 1 } } \
	    if (total == 0 || total % 3 != 0) { print "FAIL formal-tmr " top ", " total + 0 " copies matched"; bad = 1 } \
	    if (!bad) print total " copies, each in a partition of its own"; \
	    exit bad }' $(1)/matched.ids $(1)/partition.list
TMR_FILL = sed -e 's|@TOP@|$(TMR_TOP)|g' -e 's|@FILES@|$(TMR_FILES)|g' -e 's|@NETLIST@|$(TMR_DIR)/$(1).v|g' \
	  -e 's|@TIED@|$(TMR_DIR)/$(1).tied.il|g' -e '/@AMEND_TIED@/{r $(TMR_DIR)/$(1).tied' -e 'd}'

.PHONY: formal-tmr formal-tmr-kept formal-tmr-merged

# each unit: the kept netlist proves equal and the merged one fails
formal-tmr:
	@for unit in $(TMR_UNITS); do \
	  $(MAKE) --no-print-directory formal-tmr-kept formal-tmr-merged TMR_TOP=$$unit || exit 1; \
	done
	@echo "PASS formal-tmr, $(words $(TMR_UNITS)) units"

# kept copies, and the same unit flattened with no kept hierarchy
$(TMR_DIR)/kept.v $(TMR_DIR)/merged.v: $(TMR_DIR)/%.v: formal/tmr/synth_%.ys
	mkdir -p $(TMR_DIR)
	$(call TMR_FILL,$*) formal/tmr/synth_$*.ys > $(TMR_DIR)/synth_$*.ys
	$(TMR_YOSYS) -q -l $(TMR_DIR)/synth_$*.log $(TMR_DIR)/synth_$*.ys > /dev/null

# next-state bits of copy 0 that the netlist ties to a constant, as an amend
# rule for tmr.eqy, empty when there are none
$(TMR_DIR)/kept.tied $(TMR_DIR)/merged.tied: $(TMR_DIR)/%.tied: $(TMR_DIR)/%.v formal/tmr/tied.ys
	$(call TMR_FILL,$*) formal/tmr/tied.ys > $(TMR_DIR)/tied_$*.ys
	$(TMR_YOSYS) -q -l $(TMR_DIR)/tied_$*.log $(TMR_DIR)/tied_$*.ys > /dev/null
	awk '$$1 == "connect" && $$2 ~ /u_copy0\.d_i\[[0-9]+\]$$/ && $$3 ~ /^1.[01x]$$/ { \
	    name = substr($$2, 2); gsub(/[].[]/, "\\\\&", name); names = names (count++ ? "|" : "") name } \
	  END { if (count) print "amend /^(" names ")$$/" }' $(TMR_DIR)/$*.tied.il > $@
	rm -f $(TMR_DIR)/$*.tied.il

# the kept netlist must prove equal with every copy matched by name
formal-tmr-kept: $(TMR_DIR)/kept.v $(TMR_DIR)/kept.tied
	$(call TMR_FILL,kept) formal/tmr/tmr.eqy > $(TMR_DIR)/kept.eqy
	$(TMR_EQY) -f -j $(TMR_JOBS) -d $(TMR_DIR)/kept $(TMR_DIR)/kept.eqy > $(TMR_DIR)/kept.log 2>&1 || { tail -n 30 $(TMR_DIR)/kept.log; exit 1; }
	test -f $(TMR_DIR)/kept/PASS
	$(call TMR_SPLIT,$(TMR_DIR)/kept)
	@echo "PASS formal-tmr $(TMR_TOP)"

# a netlist with the copies merged must fail the same run
# eqy only sets up the partitions, and its partition makefile is run with the
# copies first and stopped at the first copy that fails, because on mnc_fault
# the joined output partition comes first in eqy's own order and takes most of
# the run
TMR_COPY_FAIL = grep -l '^FAIL' $(1)/strategies/*.u_copy[0-2].value_q.*/*/status 2> /dev/null | head -n 1

formal-tmr-merged: $(TMR_DIR)/merged.v $(TMR_DIR)/merged.tied
	$(call TMR_FILL,merged) formal/tmr/tmr.eqy > $(TMR_DIR)/merged.eqy
	rm -rf $(TMR_DIR)/merged
	$(TMR_EQY) -f -m -d $(TMR_DIR)/merged $(TMR_DIR)/merged.eqy > $(TMR_DIR)/merged.log 2>&1 || { tail -n 30 $(TMR_DIR)/merged.log; exit 1; }
	copies=$$(sed -n 's|^\(strategies/.*\.u_copy[0-2]\.value_q\..*\)/[a-z]*/status$$|\1/pdr/status|p' $(TMR_DIR)/merged/summary_targets.list | sort); \
	if [ -z "$$copies" ]; then echo "FAIL formal-tmr-merged $(TMR_TOP), no copy partition"; exit 1; fi; \
	MAKEFLAGS= setsid make --no-print-directory -C $(TMR_DIR)/merged -f strategies.mk -j $(TMR_JOBS) $$copies all >> $(TMR_DIR)/merged.log 2>&1 & run=$$!; \
	failed=; \
	while kill -0 $$run 2> /dev/null; do \
	  failed=$$($(call TMR_COPY_FAIL,$(TMR_DIR)/merged)); \
	  if [ -n "$$failed" ]; then kill -- -$$run; break; fi; \
	  sleep 5; \
	done; \
	wait $$run; \
	if [ -z "$$failed" ]; then failed=$$($(call TMR_COPY_FAIL,$(TMR_DIR)/merged)); fi; \
	if [ -n "$$failed" ]; then \
	  echo "PASS formal-tmr-merged $(TMR_TOP), the merged netlist fails in $$failed"; exit 0; fi; \
	tail -n 30 $(TMR_DIR)/merged.log; \
	if grep -q 'Successfully proved designs equivalent' $(TMR_DIR)/merged.log; then \
	  echo "FAIL formal-tmr-merged $(TMR_TOP), the merged netlist passed"; exit 1; fi; \
	echo "FAIL formal-tmr-merged $(TMR_TOP), no copy partition was found to differ"; exit 1
