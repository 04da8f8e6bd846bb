# Next-PC unit testbench

BUILD ?= build
RTL_DIR ?= rtl
VERILATOR ?= verilator

NPC_DIR := dv/npc
NPC_BUILD := $(BUILD)/npc
NPC_SIM := $(NPC_BUILD)/Vlfe_npc_tb
NPC_CYCLES ?= 100000
NPC_DIRECTED := reset_start sequential taken_stream counter rewrite straddle repaired \
  replacement bad_end tag stall stall_repair history returns trace
NPC_RUNS := $(addsuffix :1,$(NPC_DIRECTED)) reset_traffic:1 reset_traffic:2 \
  random:1 random:2 random:3 random:4 random:5 random:6
NPC_RTL := $(addprefix $(RTL_DIR)/,lfe_ram_1rw.v lfe_tage_hash.v lfe_tage_train.v lfe_tage.v \
  lfe_bank_arb.v lfe_itt.v lfe_btb_update.v lfe_btb.v lfe_ras_find.v lfe_ras_acts.v \
  lfe_ras_apply.v lfe_ras.v lfe_hist.v lfe_npc_p1.v lfe_npc_trn.v lfe_npc_p0.v lfe_npc_learn.v \
  lfe_npc_ring.v lfe_npc_acts.v lfe_npc_ftq.v lfe_ubtb.v lfe_npc.v chk/lfe_npc_chk.sv)
NPC_MACROS := $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/lfe_macros_sim.f 2>/dev/null))
NPC_TB := $(NPC_DIR)/lfe_npc_model.sv $(NPC_DIR)/lfe_npc_tb.sv

.PHONY: test-npc

$(NPC_SIM): $(NPC_RTL) $(NPC_TB) $(RTL_DIR)/lfe_defs.vh $(wildcard $(RTL_DIR)/*.vh)
	mkdir -p $(NPC_BUILD)
	$(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -j $(VL_JOBS) --x-assign unique \
	  --x-initial unique -I$(RTL_DIR) --top-module lfe_npc_tb --Mdir $(NPC_BUILD) \
	  -o Vlfe_npc_tb $(NPC_RTL) $(NPC_MACROS) $(NPC_TB) > $(NPC_BUILD)/build.log 2>&1 \
	  || (tail -40 $(NPC_BUILD)/build.log; \
	  echo "npc: build failed"; exit 1)

# Every run goes ahead after a failure, and the target fails if any run failed.
test-npc: $(NPC_SIM)
	@passed=0; failed=0; \
	for run in $(NPC_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(NPC_BUILD)/$$test.$$seed.log; \
	  if timeout 600 $(NPC_SIM) +test=$$test +seed=$$seed +cycles=$(NPC_CYCLES) \
	       +verilator+seed+$$seed +verilator+rand+reset+2 \
	       $(call cov_file,$(NPC_BUILD)/$$test.$$seed.dat) > $$log 2>&1 \
	     && grep -q "PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	    passed=$$((passed + 1)); echo "npc $$test seed $$seed: pass"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL npc $$test seed $$seed ($$log)"; \
	    grep -m 8 "ERROR\|Error\|Assertion\|TEST FAILED" $$log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "npc: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
