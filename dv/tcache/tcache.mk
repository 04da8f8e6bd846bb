# Trace-cache and fill-unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

TCACHE_DIR := dv/tcache
TCACHE_BUILD := $(BUILD)/tcache
TCACHE_SEEDS ?= 1 2 3 4 5 6
TCACHE_CYCLES ?= 40000
TCACHE_TESTS ?= redirect_positions prio_backpressure kill_fence_storm reset_traffic \
  decode_repair_drop queue_strict embedded_calls miss_run pair_self pair_inval
TCACHE_RTL := $(RTL_DIR)/lfe_ram_1rw.v $(wildcard $(RTL_DIR)/lfe_tcache_*.v) \
  $(RTL_DIR)/lfe_tcache.v $(wildcard $(RTL_DIR)/lfe_tfill_*.v) $(RTL_DIR)/lfe_tfill.v
TCACHE_CHK := $(RTL_DIR)/chk/lfe_tcache_chk.sv $(RTL_DIR)/chk/lfe_tfill_chk.sv \
  $(TCACHE_DIR)/lfe_tcache_bind.sv
TCACHE_TB := $(TCACHE_DIR)/lfe_tcache_model.sv $(TCACHE_DIR)/lfe_tcache_tb.sv

.PHONY: test-tcache

$(TCACHE_BUILD)/Vlfe_tcache_tb: $(TCACHE_RTL) $(TCACHE_CHK) $(TCACHE_TB) $(RTL_DIR)/lfe_defs.vh \
  $(wildcard $(RTL_DIR)/*.vh) $(RTL_DIR)/lfe_macros_sim.f $(wildcard $(RTL_DIR)/sim/*.v)
	mkdir -p $(TCACHE_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique \
	  --x-initial unique -I$(RTL_DIR) --top-module lfe_tcache_tb --Mdir $(TCACHE_BUILD) \
	  -o Vlfe_tcache_tb $(TCACHE_RTL) -F $(RTL_DIR)/lfe_macros_sim.f $(TCACHE_CHK) $(TCACHE_TB) \
	  > $(TCACHE_BUILD)/build.log 2>&1 || (tail -40 $(TCACHE_BUILD)/build.log; \
	  echo "tcache: build failed"; exit 1)

# Every seed and test runs even after a failure, and the target fails if any failed.
test-tcache: $(TCACHE_BUILD)/Vlfe_tcache_tb
	@passed=0; failed=0; \
	for seed in $(TCACHE_SEEDS); do \
	  log=$(TCACHE_BUILD)/seed$$seed.log; \
	  if timeout 600 $(TCACHE_BUILD)/Vlfe_tcache_tb +seed=$$seed +cycles=$(TCACHE_CYCLES) \
	       +verilator+seed+$$seed +verilator+rand+reset+2 \
	       $(call cov_file,$(TCACHE_BUILD)/seed$$seed.dat) > $$log 2>&1 \
	     && grep -q "passed, 0 failed" $$log && ! grep -q "TEST FAILED" $$log; then \
	    passed=$$((passed + 1)); echo "tcache seed $$seed: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL tcache seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	for test in $(TCACHE_TESTS); do \
	  log=$(TCACHE_BUILD)/$$test.log; \
	  if timeout 600 $(TCACHE_BUILD)/Vlfe_tcache_tb +test=$$test +seed=7 +cycles=$(TCACHE_CYCLES) \
	       +verilator+seed+7 +verilator+rand+reset+2 \
	       $(call cov_file,$(TCACHE_BUILD)/$$test.dat) > $$log 2>&1 \
	     && grep -q "passed, 0 failed" $$log && ! grep -q "TEST FAILED" $$log; then \
	    passed=$$((passed + 1)); echo "tcache $$test: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL tcache $$test ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "tcache: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
