# line and branch coverage of the rtl, in verilator

COV_DIR        ?= $(BUILD)/cov
COV_GOAL       ?= 90
COV_EXCLUSIONS ?= dv/coverage_exclusions.txt
# tests that upset flops of the generated table, which the coverage build leaves out
COV_FLOP_TESTS ?= seu upset_reach upset_tmr_all upset_class upset_cfg upset_desc_answer upset_regs_tmr codec_seu upset_log_forward upset_output_retry codec_enc_retry codec_tbin_retry upset_wout_harq upset_judge_retried upset_fifo upset_enc_fifo_idle upset_dec_shifter codec_rm_refill
# set to keep builds that are newer than every source
COV_REUSE      ?=
# set to add to the data of earlier runs instead of starting afresh
COV_KEEP       ?=

# one build per testbench serves every seed, random start states take the runtime switch
COV_VERILATE ?= verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --coverage-line --coverage-user --x-initial unique -j {jobs} \
                --output-split 10000 --output-split-cfuncs 1000 --output-groups 0 \
                +define+MNC_TB_NO_FLOP_TABLE dv/coverage.vlt rtl/lint.vlt dv/model/model.vlt {waivers} -f {filelist} --top-module {top} \
                -Mdir {dir} -o sim
COV_COMPILE  ?= make -C {dir} -f V{top}.mk -f {extra} -j {jobs} OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# a C++ file above this size holds a function that could not be split, and takes OPT_SLOW
COV_LARGE_SIZE ?= 4000000
COV_RUN      ?= {dir}/sim +verilator+seed+{seed} +verilator+coverage+file+{data}
COV_RANDOM   ?= +verilator+rand+reset+2
COV_MERGE    ?= verilator_coverage -write {out}
COV_ANNOTATE ?= verilator_coverage --annotate {dir} --annotate-min 1 {data}

# the share of coverage that CI runs, one codec build with the tests of its list
COV_CI_DIR   ?= $(BUILD)/cov-ci
COV_CI_LIST  ?= dv/coverage_ci.list
COV_CI_UNITS ?= common crc dec dma enc fault ratmatch ratrec regs sched shift top
COV_CI_WAIVERS ?= dv/coverage_waivers.txt
# jobs of the CI step, which runs beside the tests
COV_CI_JOBS  ?= $(JOBS)

export COV_VERILATE COV_COMPILE COV_LARGE_SIZE COV_RUN COV_RANDOM COV_MERGE COV_ANNOTATE

.PHONY: coverage coverage-report coverage-ci coverage-rank coverage-points

coverage: vectors
	$(PYTHON) scripts/coverage.py --list $(TESTS) --workdir $(COV_DIR) --jobs $(JOBS) \
	  --only "$(ONLY)" --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL) --flop-tests "$(COV_FLOP_TESTS)" \
	  --waivers $(COV_CI_WAIVERS) $(if $(COV_REUSE),--reuse) $(if $(COV_KEEP),--keep); code=$$?; \
	  if [ $$code -eq 3 ]; then echo "coverage goal missed"; fi; exit $$code

coverage-report:
	$(PYTHON) scripts/coverage.py --report-only --workdir $(COV_DIR) \
	  --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL) --waivers $(COV_CI_WAIVERS)

coverage-ci: vectors
	$(PYTHON) scripts/coverage.py --list $(COV_CI_LIST) --workdir $(COV_CI_DIR) --jobs $(COV_CI_JOBS) \
	  --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL) --flop-tests "$(COV_FLOP_TESTS)" \
	  --units "$(COV_CI_UNITS)" --waivers $(COV_CI_WAIVERS) $(if $(COV_REUSE),--reuse); code=$$?; \
	  if [ $$code -eq 3 ]; then echo "coverage goal missed"; fi; exit $$code

# tests of the last make coverage in the order that adds the most per CPU second
coverage-rank:
	$(PYTHON) scripts/coverage.py --rank --workdir $(COV_DIR) --exclusions $(COV_EXCLUSIONS)

# every user cover point of the last run with its count and the tests that hit it
coverage-points:
	$(PYTHON) scripts/coverage.py --points --workdir $(COV_DIR) --exclusions $(COV_EXCLUSIONS)
