ENC_FAULT_DIR ?= $(BUILD)/enc_selfcheck

.PHONY: enc-selfcheck

# a copy of the design with one wrong lane in every extension parity column, which the
# check pass must catch on every attempt while no column of the block leaves the encoder
enc-selfcheck:
	rm -rf $(ENC_FAULT_DIR)
	mkdir -p $(ENC_FAULT_DIR)
	cp -r rtl dv scripts $(ENC_FAULT_DIR)/
	sed -i "s/      wr_data_o = acc_next;/      wr_data_o = acc_next ^ ZMax'(1);/" \
	  $(ENC_FAULT_DIR)/rtl/enc/mnc_enc_core.sv
	grep -q "wr_data_o = acc_next ^ ZMax'(1);" $(ENC_FAULT_DIR)/rtl/enc/mnc_enc_core.sv
	echo "enc@selfcheck dv/unit/enc/tb.f tb 1 +selfcheck" > $(ENC_FAULT_DIR)/selfcheck.list
	cd $(ENC_FAULT_DIR) && $(PYTHON) scripts/run_tests.py --list selfcheck.list --logdir log --jobs 1
