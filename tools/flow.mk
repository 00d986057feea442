# team tool commands, included by the Makefile

SIM_TEMPLATE   ?= poppy sim -f {filelist} --top {top} --seed {seed} --stop-after-errors 1 $(SIM_CACHE_OPTION) {args}
SIM_CACHE      ?= $(abspath $(or $(BUILD),build))/sim_cache
SIM_CACHE_OPTION = $(if $(SIM_CACHE),--cache $(SIM_CACHE))
SIM_RANDOM     ?= --two-state=random:{seed} --two-state-module {module}
SIM_LINT_TEMPLATE ?= poppy sim --lint-only -f {filelist} --top {top}
ELAB_CMD       ?= gatesyn lint --top $(TOP) --rules chip --no-latches
SYNTH_CMD      ?= gatesyn
EQUIV_CMD      ?= eqcheck
PNR_EXE        ?= /usr/local/bin/laypnr
