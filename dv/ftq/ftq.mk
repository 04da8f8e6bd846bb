# FTQ unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

FTQ_DIR := dv/ftq
FTQ_BUILD := $(BUILD)/ftq
FTQ_SEEDS ?= 1 2 3 4 5 6
FTQ_CYCLES ?= 200000
FTQ_PLUSARGS ?=
FTQ_SOURCES := $(RTL_DIR)/lfe_ftq.v $(FTQ_DIR)/lfe_ftq_model.sv $(FTQ_DIR)/lfe_ftq_tb.sv
FTQ_CHK := $(wildcard $(RTL_DIR)/chk/lfe_ftq_chk.sv)

.PHONY: test-ftq

$(FTQ_BUILD)/Vlfe_ftq_tb: $(FTQ_SOURCES) $(FTQ_CHK) $(FTQ_DIR)/lfe_ftq_bind.sv $(RTL_DIR)/lfe_defs.vh
	mkdir -p $(FTQ_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique --x-initial unique \
	  -I$(RTL_DIR) --top-module lfe_ftq_tb --Mdir $(FTQ_BUILD) -o Vlfe_ftq_tb \
	  $(RTL_DIR)/lfe_ftq.v $(FTQ_CHK) $(if $(FTQ_CHK),$(FTQ_DIR)/lfe_ftq_bind.sv) \
	  $(FTQ_DIR)/lfe_ftq_model.sv $(FTQ_DIR)/lfe_ftq_tb.sv

# Every seed runs even after a failure, and the target fails if any seed failed.
test-ftq: $(FTQ_BUILD)/Vlfe_ftq_tb
	@passed=0; failed=0; \
	for seed in $(FTQ_SEEDS); do \
	  if $(FTQ_BUILD)/Vlfe_ftq_tb +seed=$$seed +cycles=$(FTQ_CYCLES) $(FTQ_PLUSARGS) \
	       +verilator+seed+$$seed +verilator+rand+reset+2 \
	       $(call cov_file,$(FTQ_BUILD)/seed$$seed.dat) > $(FTQ_BUILD)/seed$$seed.log 2>&1 \
	     && grep -q "PASSED" $(FTQ_BUILD)/seed$$seed.log; then \
	    passed=$$((passed + 1)); echo "ftq seed $$seed: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "ftq seed $$seed: FAIL ($(FTQ_BUILD)/seed$$seed.log)"; \
	    grep -m 4 "ERROR\|Error\|Assertion\|TEST FAILED" $(FTQ_BUILD)/seed$$seed.log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "ftq: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
