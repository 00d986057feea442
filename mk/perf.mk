PERF_BLOCKS  ?= 1000
PERF_BATCH   ?= 50
PERF_WORKERS ?= 3
PERF_OUT     ?= $(BUILD)/perf
PERF_ARGS    ?=

.PHONY: perf

# block error rate study, outside the regression
perf:
	mkdir -p $(PERF_OUT)
	cd dv/gen && $(PYTHON) perf_study.py --sched ../tests/cases/sched/sched_image.hex \
		--out $(abspath $(PERF_OUT)) --blocks $(PERF_BLOCKS) --batch $(PERF_BATCH) \
		--workers $(PERF_WORKERS) $(PERF_ARGS)
