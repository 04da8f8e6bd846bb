# Line, branch and cover-point coverage over the Verilator runs of make test.

PYTHON ?= python3
VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR := dv/coverage
COV_OUT = $(BUILD)/coverage
# With line coverage Verilator reports a combinational loop through next-PC select's
# return-stack pushes (UNOPTFLAT) that the plain build does not, so that warning is let pass.
# Functions are split at 1,000 statements, and coverage.vlt leaves the checkers without line
# points. Together they break up the top level's largest function, whose compile otherwise
# keeps one core busy for more than 25 minutes.
COV_SPLIT ?= 1000
COV_VERILATOR = $(VERILATOR) --coverage-line --coverage-user -Wno-UNOPTFLAT \
  --output-split 5000 --output-split-cfuncs $(COV_SPLIT) $(COV_DIR)/coverage.vlt

# Each run writes its own data file when the submake sets COV_DATA.
cov_file = $(if $(COV_DATA),+verilator+coverage+file+$(1))

# DATA FILES
# One per run of each testbench's list, named after the run's log.
COV_FILES = \
  $(foreach s,$(FTQ_SEEDS),$(COV_OUT)/ftq/seed$(s).dat) \
  $(foreach r,$(NPC_RUNS),$(COV_OUT)/npc/$(subst :,.,$(r)).dat) \
  $(foreach s,$(RAS_SEEDS),$(COV_OUT)/ras/ras.$(s).dat) \
  $(foreach s,$(ICACHE_SEEDS),$(COV_OUT)/icache/seed$(s).dat) \
  $(foreach t,$(ICACHE_TESTS),$(COV_OUT)/icache/$(t).dat) \
  $(foreach s,$(PREDECODE_SEEDS),$(COV_OUT)/predecode/seed$(s).dat) \
  $(foreach r,$(BPU_RUNS),$(COV_OUT)/bpu/$(subst :,.,$(r)).dat) \
  $(foreach s,$(TCACHE_SEEDS),$(COV_OUT)/tcache/seed$(s).dat) \
  $(foreach t,$(TCACHE_TESTS),$(COV_OUT)/tcache/$(t).dat) \
  $(patsubst $(DV_OUT)/%.result,$(COV_OUT)/top/%.dat,$(DV_TEST_RESULTS))

.PHONY: coverage coverage-report

# The runs go on after a failing test, so that the report still sees every data file, and a
# failing test fails the target afterwards. Old data files are removed first, because a run
# that stops before its end writes none. The top level is named first, so that its long build
# can start early.
coverage:
	@rm -rf $(COV_FILES) $(COV_OUT)/top/runs
	@status=0; \
	$(MAKE) --no-print-directory -k BUILD=$(COV_OUT) VERILATOR="$(COV_VERILATOR)" COV_DATA=1 \
	  DV_SUMMARY_ARGS="--build-tag coverage" test-top test-units || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; fi; \
	exit $$status

coverage-report:
	$(VERILATOR_COVERAGE) --write $(COV_OUT)/merged.dat $(wildcard $(COV_FILES))
	$(PYTHON) dv/scripts/coverage.py --units $(COV_DIR)/units.tsv \
	  --exclusions $(COV_DIR)/exclusions.tsv --known README.md \
	  --plans doc/test_plan.rst doc/design_review.rst --merged $(COV_OUT)/merged.dat \
	  --uncovered $(COV_OUT)/uncovered.txt $(COV_FILES)
