# I-cache unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

ICACHE_DIR := dv/icache
ICACHE_BUILD := $(BUILD)/icache
ICACHE_SEEDS ?= 1 2 3 4 5 6
ICACHE_CYCLES ?= 60000
ICACHE_TESTS ?= error_first_beat install_after_inval inval_without_install fencei_install_cycle \
  kill_f1_result valid_bits_f0 pf_hit pf_join pf_inval_race pf_fencei_race pf_error \
  pf_keep_demand pf_drop pf_reset cancel_no_alloc restart_install trace_hold_repair
ICACHE_RTL := $(RTL_DIR)/lfe_ram_1rw.v $(RTL_DIR)/lfe_pfetch.v $(RTL_DIR)/lfe_icache_fill.v \
  $(RTL_DIR)/lfe_icache.v
ICACHE_CHK := $(RTL_DIR)/chk/lfe_icache_chk.sv $(ICACHE_DIR)/lfe_icache_bind.sv
ICACHE_TB := $(ICACHE_DIR)/lfe_icache_model.sv $(ICACHE_DIR)/lfe_icache_tb.sv

.PHONY: test-icache

$(ICACHE_BUILD)/Vlfe_icache_tb: $(ICACHE_RTL) $(ICACHE_CHK) $(ICACHE_TB) $(RTL_DIR)/lfe_defs.vh \
  $(RTL_DIR)/lfe_macros_sim.f $(wildcard $(RTL_DIR)/sim/*.v)
	mkdir -p $(ICACHE_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique \
	  --x-initial unique -I$(RTL_DIR) --top-module lfe_icache_tb --Mdir $(ICACHE_BUILD) \
	  -o Vlfe_icache_tb $(ICACHE_RTL) -F $(RTL_DIR)/lfe_macros_sim.f $(ICACHE_CHK) $(ICACHE_TB) \
	  > $(ICACHE_BUILD)/build.log 2>&1 || (tail -40 $(ICACHE_BUILD)/build.log; \
	  echo "icache: build failed"; exit 1)

# Every seed and directed test runs even after a failure, and the target fails if any failed.
test-icache: $(ICACHE_BUILD)/Vlfe_icache_tb
	@passed=0; failed=0; \
	for seed in $(ICACHE_SEEDS); do \
	  log=$(ICACHE_BUILD)/seed$$seed.log; \
	  if timeout 300 $(ICACHE_BUILD)/Vlfe_icache_tb +seed=$$seed +cycles=$(ICACHE_CYCLES) \
	       +verilator+seed+$$seed +verilator+rand+reset+2 \
	       $(call cov_file,$(ICACHE_BUILD)/seed$$seed.dat) > $$log 2>&1 \
	     && grep -q "passed, 0 failed" $$log && ! grep -q "TEST FAILED" $$log; then \
	    passed=$$((passed + 1)); echo "icache seed $$seed: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL icache seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	for test in $(ICACHE_TESTS); do \
	  log=$(ICACHE_BUILD)/$$test.log; \
	  if timeout 60 $(ICACHE_BUILD)/Vlfe_icache_tb +test=$$test +verilator+seed+1 \
	       +verilator+rand+reset+2 $(call cov_file,$(ICACHE_BUILD)/$$test.dat) > $$log 2>&1 \
	     && grep -q "passed, 0 failed" $$log && ! grep -q "TEST FAILED" $$log; then \
	    passed=$$((passed + 1)); echo "icache $$test: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL icache $$test ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "icache: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
