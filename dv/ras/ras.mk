# Return-stack unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

RAS_DIR := dv/ras
RAS_BUILD := $(BUILD)/ras
RAS_SIM := $(RAS_BUILD)/Vlfe_ras_tb
RAS_CYCLES ?= 100000
RAS_SEEDS := 1 2 3 4
RAS_RTL := $(addprefix $(RTL_DIR)/,lfe_ras_find.v lfe_ras_apply.v lfe_ras.v chk/lfe_ras_chk.sv)

.PHONY: test-ras

$(RAS_SIM): $(RAS_RTL) $(RAS_DIR)/lfe_ras_tb.sv $(RTL_DIR)/lfe_defs.vh
	mkdir -p $(RAS_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique \
	  --x-initial unique -I$(RTL_DIR) --top-module lfe_ras_tb --Mdir $(RAS_BUILD) \
	  -o Vlfe_ras_tb $(RAS_RTL) $(RAS_DIR)/lfe_ras_tb.sv > $(RAS_BUILD)/build.log 2>&1 \
	  || (tail -40 $(RAS_BUILD)/build.log; echo "ras: build failed"; exit 1)

# Every seed runs after a failure, and the target fails if any seed failed.
test-ras: $(RAS_SIM)
	@passed=0; failed=0; \
	for seed in $(RAS_SEEDS); do \
	  log=$(RAS_BUILD)/ras.$$seed.log; \
	  if timeout 900 $(RAS_SIM) +seed=$$seed +cycles=$(RAS_CYCLES) +verilator+seed+$$seed \
	       +verilator+rand+reset+2 $(call cov_file,$(RAS_BUILD)/ras.$$seed.dat) > $$log 2>&1 && grep -q "^TEST PASSED ras$$" $$log; then \
	    passed=$$((passed + 1)); echo "ras seed $$seed: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL ras seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "ras: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
