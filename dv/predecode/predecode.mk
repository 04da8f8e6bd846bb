# Predecode unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

PREDECODE_DIR := dv/predecode
PREDECODE_BUILD := $(BUILD)/predecode
PREDECODE_SEEDS ?= 1 2 3 4 5 6
PREDECODE_CYCLES ?= 100000
PREDECODE_RTL := $(RTL_DIR)/lfe_rvc_expand.v $(RTL_DIR)/lfe_predecode.v
PREDECODE_CHK := $(if $(wildcard $(RTL_DIR)/chk/lfe_predecode_chk.sv), \
  $(RTL_DIR)/chk/lfe_predecode_chk.sv $(PREDECODE_DIR)/lfe_predecode_bind.sv)
PREDECODE_TB := $(PREDECODE_DIR)/lfe_predecode_model.sv $(PREDECODE_DIR)/lfe_predecode_tb.sv

.PHONY: test-predecode

$(PREDECODE_BUILD)/Vlfe_predecode_tb: $(PREDECODE_RTL) $(PREDECODE_CHK) $(PREDECODE_TB) \
  $(RTL_DIR)/lfe_defs.vh
	mkdir -p $(PREDECODE_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique \
	  --x-initial unique -I$(RTL_DIR) --top-module lfe_predecode_tb --Mdir $(PREDECODE_BUILD) \
	  -o Vlfe_predecode_tb $(PREDECODE_RTL) $(PREDECODE_CHK) $(PREDECODE_TB) \
	  > $(PREDECODE_BUILD)/build.log 2>&1 || (tail -40 $(PREDECODE_BUILD)/build.log; \
	  echo "predecode: build failed"; exit 1)

# Every seed runs even after a failure, and the target fails if any seed failed.
test-predecode: $(PREDECODE_BUILD)/Vlfe_predecode_tb
	@passed=0; failed=0; \
	for seed in $(PREDECODE_SEEDS); do \
	  log=$(PREDECODE_BUILD)/seed$$seed.log; \
	  if timeout 300 $(PREDECODE_BUILD)/Vlfe_predecode_tb +seed=$$seed +cycles=$(PREDECODE_CYCLES) \
	       +verilator+seed+$$seed +verilator+rand+reset+2 \
	       $(call cov_file,$(PREDECODE_BUILD)/seed$$seed.dat) > $$log 2>&1 \
	     && grep -q "passed, 0 failed" $$log && ! grep -q "TEST FAILED" $$log; then \
	    passed=$$((passed + 1)); echo "predecode seed $$seed: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL predecode seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "predecode: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
