CRCATTACH_FAULT_DIR ?= $(BUILD)/crcattach_faults

# planted faults of the encode input stage, each on its own copy of the design: the
# testbench must end with a failure on at least one run of each, and a copy that does not
# build counts as not caught. The simulator stops at the first error, before the testbench
# prints its verdict, so a run is failed by its first error line.
CRCATTACH_FAULTS = \
  no_parity:pack:'s/assign mismatch = in_parity_i .*;/assign mismatch = 1'"'"'b0;/' \
  no_compare:top:'s/assign crc_mismatch = .*;/assign crc_mismatch = 1'"'"'b0;/' \
  no_rewind:top:'s/assign rewind     = .*;/assign rewind     = '"'"'0;/' \
  no_pad_mask:top:'s/assign crc_data   = .*;/assign crc_data   = w_q;/' \
  no_column_err:top:'s/assign column_err = .*;/assign column_err = rd_bus_err;/' \
  no_beat_compare:read:'s/assign beat_differ_o  = .*;/assign beat_differ_o  = 1'"'"'b0;/'

.PHONY: crcattach-faults

crcattach-faults:
	rm -rf $(CRCATTACH_FAULT_DIR)
	mkdir -p $(CRCATTACH_FAULT_DIR)
	@set -e; missed=0; \
	for fault in $(CRCATTACH_FAULTS); do \
	  name=$${fault%%:*}; rest=$${fault#*:}; part=$${rest%%:*}; edit=$${rest#*:}; \
	  case $$part in pack) file=rtl/crc/mnc_crc_attach_pack.sv;; read) file=rtl/crc/mnc_crc_attach_read.sv;; \
	    *) file=rtl/crc/mnc_crc_attach.sv;; esac; \
	  dir=$(CRCATTACH_FAULT_DIR)/$$name; mkdir -p $$dir; cp -r rtl dv scripts $$dir/; \
	  sed -i "$$edit" $$dir/$$file; \
	  if cmp -s $$file $$dir/$$file; then echo "FAIL crcattach-faults: $$name left $$file unchanged"; exit 1; fi; \
	  { echo "crcattach@1 dv/unit/crcattach/tb.f tb 1"; \
	    for seed in 3 7 11; do echo "crcattach@upset_$$seed dv/unit/crcattach/tb.f tb $$seed +upsets"; done; \
	  } > $$dir/faults.list; \
	  if ! (cd $$dir && slang -q -f dv/unit/crcattach/lint.f --top mnc_crc_attach > build.log 2>&1); then \
	    echo "MISSED   $$name (does not build)"; missed=$$((missed + 1)); continue; fi; \
	  (cd $$dir && $(PYTHON) scripts/run_tests.py --list faults.list --logdir log --jobs $(JOBS) > run.log 2>&1) || true; \
	  if grep -qE '^ERROR: |\[ProcAssertFail\]|FAIL crcattach' $$dir/log/*.log; then echo "caught   $$name"; \
	  else echo "MISSED   $$name"; missed=$$((missed + 1)); fi; \
	done; \
	if [ $$missed -ne 0 ]; then echo "FAIL crcattach-faults: $$missed planted faults not caught"; exit 1; fi; \
	echo "PASS crcattach-faults"
