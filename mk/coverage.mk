# line and branch coverage of the rtl, in verilator

COV_DIR        ?= $(BUILD)/cov
COV_GOAL       ?= 90
COV_EXCLUSIONS ?= dv/coverage_exclusions.txt
# tests that upset flops of the generated table, which the coverage build leaves out
COV_FLOP_TESTS ?= seu upset_reach upset_tmr_all upset_class upset_cfg upset_desc_answer upset_regs_tmr
# set to keep builds that are newer than every source
COV_REUSE      ?=
# set to add to the data of earlier runs instead of starting afresh
COV_KEEP       ?=

# one build per testbench serves every seed, random start states take the runtime switch
COV_VERILATE ?= verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --coverage-line --coverage-user --x-initial unique -j {jobs} \
                --output-split 10000 --output-split-cfuncs 1000 --output-groups 0 \
                +define+MNC_TB_NO_FLOP_TABLE rtl/lint.vlt dv/model/model.vlt {waivers} -f {filelist} --top-module {top} \
                -Mdir {dir} -o sim
COV_COMPILE  ?= make -C {dir} -f V{top}.mk -f {extra} -j {jobs} OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# a C++ file above this size holds a function that could not be split, and takes OPT_SLOW
COV_LARGE_SIZE ?= 4000000
COV_RUN      ?= {dir}/sim +verilator+seed+{seed} +verilator+coverage+file+{data}
COV_RANDOM   ?= +verilator+rand+reset+2
COV_MERGE    ?= verilator_coverage -write {out}
COV_ANNOTATE ?= verilator_coverage --annotate {dir} --annotate-min 1 {data}

export COV_VERILATE COV_COMPILE COV_LARGE_SIZE COV_RUN COV_RANDOM COV_MERGE COV_ANNOTATE

.PHONY: coverage coverage-report

coverage: vectors
	$(PYTHON) scripts/coverage.py --list $(TESTS) --workdir $(COV_DIR) --jobs $(JOBS) \
	  --only "$(ONLY)" --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL) --flop-tests "$(COV_FLOP_TESTS)" \
	  $(if $(COV_REUSE),--reuse) $(if $(COV_KEEP),--keep); code=$$?; \
	  if [ $$code -eq 3 ]; then echo "coverage goal missed"; fi; exit $$code

coverage-report:
	$(PYTHON) scripts/coverage.py --report-only --workdir $(COV_DIR) \
	  --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL)
