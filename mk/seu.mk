SEU_UPSETS ?= 2000
SEU_RUNS   ?= 2
SEU_SEED   ?= 1
SEU_ARGS   ?=
SEU_DIR    ?= $(BUILD)/seu
SEU_JOBS   ?= $(SEU_RUNS)

SEU_SEEDS = $(shell seq $(SEU_SEED) $$(($(SEU_SEED) + $(SEU_RUNS) - 1)))

.PHONY: seu seu-flops upset-places

# upset campaign outside the regression, split into runs on consecutive fixed seeds
# a failed run still gets the summary, and the target fails after it
seu:
	mkdir -p $(SEU_DIR)
	rm -f $(SEU_DIR)/seu.list $(SEU_DIR)/seu_*.log
	for seed in $(SEU_SEEDS); do \
	  echo "seu_$$seed dv/tb/tb.f tb $$seed +test=seu +name=seu_$$seed +upsets=$$(($(SEU_UPSETS) / $(SEU_RUNS))) +max_cycles=4000000000 $(SEU_ARGS)" >> $(SEU_DIR)/seu.list; \
	done
	$(PYTHON) scripts/run_tests.py --list $(SEU_DIR)/seu.list --logdir $(SEU_DIR) --jobs $(SEU_JOBS) --timeout 21600; \
	  runs=$$?; \
	  $(PYTHON) scripts/seu_summary.py --upsets $$(($(SEU_UPSETS) / $(SEU_RUNS) * $(SEU_RUNS))) \
	    $(foreach seed,$(SEU_SEEDS),$(SEU_DIR)/seu_$(seed).log) && exit $$runs

# the same campaign with upsets in flops only
seu-flops:
	$(MAKE) --no-print-directory seu SEU_UPSETS=300 SEU_ARGS=+upset_kind=flop SEU_DIR=$(BUILD)/seu_flops

# the generated lists of flops that the injector reaches, written again after an RTL change
upset-places:
	$(PYTHON) dv/gen/gen_upset_places.py --filelist $(FILELIST) --top $(TOP) --workdir $(BUILD)/upset_places
	if [ -f rtl/mnc_decoder96.f ]; then \
	  $(PYTHON) dv/gen/gen_upset_places.py --filelist rtl/mnc_decoder96.f --top mnc_top_zmax96 --instance u_top \
	    --out dv/tb/mnc_tb_upset_flops_zmax96.svh --workdir $(BUILD)/upset_places_zmax96; fi

# the codec build's campaign, decode and encode jobs in turn
SEU_CODEC_UPSETS ?= 2000
SEU_CODEC_RUNS   ?= 2
SEU_CODEC_DIR    ?= $(BUILD)/seu_codec
SEU_CODEC_JOBS   ?= $(SEU_CODEC_RUNS)

SEU_CODEC_SEEDS = $(shell seq $(SEU_SEED) $$(($(SEU_SEED) + $(SEU_CODEC_RUNS) - 1)))

.PHONY: seu-codec seu-codec-flops upset-places-codec

seu-codec:
	mkdir -p $(SEU_CODEC_DIR)
	rm -f $(SEU_CODEC_DIR)/seu.list $(SEU_CODEC_DIR)/codec_seu_*.log
	for seed in $(SEU_CODEC_SEEDS); do \
	  echo "codec_seu_$$seed dv/tb/tb_codec.f tb $$seed +test=codec_seu +name=codec_seu_$$seed +upsets=$$(($(SEU_CODEC_UPSETS) / $(SEU_CODEC_RUNS))) +max_cycles=4000000000 $(SEU_ARGS)" >> $(SEU_CODEC_DIR)/seu.list; \
	done
	$(PYTHON) scripts/run_tests.py --list $(SEU_CODEC_DIR)/seu.list --logdir $(SEU_CODEC_DIR) --jobs $(SEU_CODEC_JOBS) --timeout 21600; \
	  runs=$$?; \
	  $(PYTHON) scripts/seu_summary.py --upsets $$(($(SEU_CODEC_UPSETS) / $(SEU_CODEC_RUNS) * $(SEU_CODEC_RUNS))) \
	    $(foreach seed,$(SEU_CODEC_SEEDS),$(SEU_CODEC_DIR)/codec_seu_$(seed).log) && exit $$runs

# the codec campaign with upsets in flops only
seu-codec-flops:
	$(MAKE) --no-print-directory seu-codec SEU_CODEC_UPSETS=300 SEU_ARGS=+upset_kind=flop SEU_CODEC_DIR=$(BUILD)/seu_codec_flops

# the codec build's flop list, written again after an RTL change
upset-places-codec:
	$(PYTHON) dv/gen/gen_upset_places.py --filelist $(CODEC_FILELIST) --top $(CODEC_TOP) --instance u_top \
	  --out dv/tb/mnc_tb_upset_flops_codec.svh --workdir $(BUILD)/upset_places_codec

upset-places: upset-places-codec
