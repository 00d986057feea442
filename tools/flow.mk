# team tool commands, included by the Makefile

SIM_TEMPLATE   ?= poppy sim -f {filelist} --top {top} --seed {seed} {args}
SIM_RANDOM     ?= --two-state=random:{seed} --two-state-module {module}
SIM_LINT_TEMPLATE ?= poppy sim --lint-only -f {filelist} --top {top}
ELAB_CMD       ?= gatesyn lint --top mnc_top --rules chip --no-latches
SYNTH_CMD      ?= gatesyn
EQUIV_CMD      ?= eqcheck
PNR_EXE        ?= /usr/local/bin/laypnr
