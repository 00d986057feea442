PERF_BLOCKS  ?= 1000
PERF_BATCH   ?= 50
PERF_WORKERS ?= 3
PERF_OUT     ?= $(BUILD)/perf
PERF_ARGS    ?=
PERF_RTL     ?= $(PERF_OUT)/rtl
PERF_RTL_ARGS ?=
PERF_RTL_JOBS ?= 2
PERF_SCHED   := ../tests/cases/sched/sched_image.hex

.PHONY: perf perf-study perf-rtl

# block error rate study, outside the regression
perf: perf-rtl
	$(MAKE) perf-study

# the study alone, for training runs of arithmetic variants
perf-study:
	mkdir -p $(PERF_OUT)
	cd dv/gen && nice -n 10 $(PYTHON) perf_study.py --sched $(PERF_SCHED) \
		--out $(abspath $(PERF_OUT)) --blocks $(PERF_BLOCKS) --batch $(PERF_BATCH) \
		--workers $(PERF_WORKERS) $(PERF_ARGS)

# a few blocks of the study through the decoder testbench and the model check
perf-rtl:
	rm -rf $(PERF_RTL)
	mkdir -p $(PERF_RTL)
	cd dv/gen && $(PYTHON) perf_study.py --sched $(PERF_SCHED) --rtl-cases $(abspath $(PERF_RTL))/cases $(PERF_RTL_ARGS)
	printf '%s\n' \
		'model_check@perf dv/model/check/tb.f tb 1 +cases=$(PERF_RTL)/cases +no_ratrec +no_harq' \
		'dec@perf dv/unit/dec/tb.f tb 1 +cases=$(PERF_RTL)/cases' > $(PERF_RTL)/tests.list
	$(PYTHON) scripts/run_tests.py --list $(PERF_RTL)/tests.list --logdir $(PERF_RTL)/log --jobs $(PERF_RTL_JOBS)
	cd dv/gen && $(PYTHON) perf_study.py --rtl-cases $(abspath $(PERF_RTL))/cases \
		--rtl-log $(abspath $(PERF_RTL))/log/dec@perf.log
