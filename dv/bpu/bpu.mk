# Predictor unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

BPU_DIR := dv/bpu
BPU_BUILD := $(BUILD)/bpu
BPU_SIM := $(BPU_BUILD)/Vlfe_bpu_tb
BPU_CYCLES ?= 60000
BPU_BASE_RUNS := random:1 random:2 random:3 slots:1 deep_calls:1 deep_calls:2 ras_wrap:1 \
  backpressure:1 reset_traffic:1 reset_traffic:2 learn_biased:1 learn_calls:1 embedded_calls:1 \
  itt_targets:2 itt_trace_exits:1 learn_period:1 learn_phases:1 learn_phases:2 learn_phases:3 \
  found_calls:1 found_calls:2 found_returns:1 found_returns:2
BPU_PAIR_RUNS := pairs:1 pairs:2 pair_loops:1 pair_cut:1 pair_slots:1 pair_slots:2 train_full:1 \
  leaf_sites:1 nested_calls:1 pair_toggle:1
# Every earlier run again with the pair bit set (TEST_nopairs).
BPU_RUNS := $(BPU_BASE_RUNS) $(BPU_PAIR_RUNS) $(subst :,_nopairs:,$(BPU_BASE_RUNS))
# Units are found by module name in the RTL folder, so the list follows the design as it
# grows.
BPU_TB := $(BPU_DIR)/lfe_bpu_model.sv $(BPU_DIR)/lfe_bpu_mon.sv $(BPU_DIR)/lfe_bpu_bind.sv \
  $(BPU_DIR)/lfe_bpu_tb.sv
BPU_CHK := $(addprefix $(RTL_DIR)/chk/,lfe_npc_chk.sv lfe_ftq_chk.sv lfe_btb_chk.sv \
  lfe_itt_chk.sv lfe_ras_chk.sv lfe_bank_arb_chk.sv)

.PHONY: test-bpu

$(BPU_SIM): $(BPU_TB) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/sim/*.v) $(BPU_CHK)
	mkdir -p $(BPU_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique \
	  --x-initial unique -Wno-fatal -I$(RTL_DIR) -y $(RTL_DIR) -y $(RTL_DIR)/sim +libext+.v \
	  --top-module lfe_bpu_tb --Mdir $(BPU_BUILD) -o Vlfe_bpu_tb \
	  $(RTL_DIR)/lfe_npc.v $(RTL_DIR)/lfe_ftq.v $(BPU_CHK) $(BPU_TB) \
	  > $(BPU_BUILD)/build.log 2>&1 || (tail -40 $(BPU_BUILD)/build.log; \
	  echo "bpu: build failed"; exit 1)

# Every run goes ahead after a failure, four at a time, and the target fails if any run
# failed that the README's known issues do not list as `bpu-<test>-<seed>`. A listed name that
# is no run of the list is reported.
BPU_JOBS ?= 4

test-bpu: $(BPU_SIM)
	@printf '%s\n' $(BPU_RUNS) | xargs -P $(BPU_JOBS) -I RUN sh -c '\
	  test=$${0%%:*}; seed=$${0##*:}; log=$(BPU_BUILD)/$$test.$$seed.log; \
	  timeout 600 $(BPU_SIM) +test=$$test +seed=$$seed +cycles=$(BPU_CYCLES) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call cov_file,$(BPU_BUILD)/$$test.$$seed.dat) > $$log 2>&1; \
	  if grep -q "PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	    echo "pass" > $$log.result; else echo "fail" > $$log.result; fi' RUN
	@passed=0; failed=0; known=0; \
	for run in $(BPU_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(BPU_BUILD)/$$test.$$seed.log; \
	  if grep -q "^pass" $$log.result 2>/dev/null; then \
	    passed=$$((passed + 1)); echo "bpu $$test seed $$seed: pass"; \
	  elif grep -q "^- \`bpu-$$test-$$seed\`: " README.md; then \
	    known=$$((known + 1)); echo "KNOWN bpu $$test seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL bpu $$test seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	  grep "mispredicted blocks per thousand" $$log | sed "s/^/  $$test: /"; \
	done; \
	for name in $$(sed -n 's/^- `\(bpu-[^`]*\)`: .*/\1/p' README.md); do \
	  case " $(foreach r,$(BPU_RUNS),bpu-$(subst :,-,$(r))) " in \
	    *" $$name "*) ;; \
	    *) echo "NOTE $$name is listed as a known issue but is not a run of this list";; \
	  esac; \
	done; \
	echo "bpu: $$passed passed, $$failed failed"; \
	if [ $$known -gt 0 ]; then echo "($$known failing on the known-issues list)"; fi; \
	test $$failed -eq 0

# One run of the list by its test name, as the planted-fault table names it.
test-bpu-%: $(BPU_SIM)
	@$(MAKE) --no-print-directory test-bpu BPU_RUNS="$(filter $*:%,$(BPU_RUNS))"

# The runs of the list, or of one test, for the planted-fault script, which makes them a few
# at a time with BPU_RUNS and BPU_JOBS.
.PHONY: print-test-bpu-runs

print-test-bpu-runs:
	@echo $(BPU_RUNS)

print-test-bpu-%-runs:
	@echo $(filter $*:%,$(BPU_RUNS))
