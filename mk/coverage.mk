# line and branch coverage of the rtl, in verilator

COV_DIR        ?= $(BUILD)/cov
COV_GOAL       ?= 90
COV_EXCLUSIONS ?= dv/coverage_exclusions.txt

# one build per testbench serves every seed, random start states take the runtime switch
COV_BUILD    ?= verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --coverage-line --coverage-user --x-initial unique -j {jobs} \
                rtl/lint.vlt dv/model/model.vlt {waivers} -f {filelist} --top-module {top} \
                -Mdir {dir} -o sim
COV_RUN      ?= {dir}/sim +verilator+seed+{seed} +verilator+coverage+file+{data}
COV_RANDOM   ?= +verilator+rand+reset+2
COV_MERGE    ?= verilator_coverage -write {out}
COV_ANNOTATE ?= verilator_coverage --annotate {dir} --annotate-min 1 {data}

export COV_BUILD COV_RUN COV_RANDOM COV_MERGE COV_ANNOTATE

.PHONY: coverage coverage-report

coverage: vectors
	$(PYTHON) scripts/coverage.py --list $(TESTS) --workdir $(COV_DIR) --jobs $(JOBS) \
	  --only "$(ONLY)" --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL); code=$$?; \
	  if [ $$code -eq 3 ]; then echo "coverage goal missed"; fi; exit $$code

coverage-report:
	$(PYTHON) scripts/coverage.py --report-only --workdir $(COV_DIR) \
	  --exclusions $(COV_EXCLUSIONS) --goal $(COV_GOAL)
