# Steps run by the team's commercial tools: elaboration check and the second simulator.

GATESYN ?= gatesyn
POPPY   ?= poppy

ELAB_MACROS := $(RTL_DIR)/sim/fakeram7_256x256.v $(RTL_DIR)/sim/fakeram7_256x34.v

# ELABORATION: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(addprefix --ours ,$(ELAB_MACROS)) -I$(RTL_DIR) -F $(RTL_F) \
	  2>&1 | tee $(BUILD)/elab/elab.log; test $${PIPESTATUS[0]} -eq 0

# SECOND SIMULATOR: every program on one seed, the directed runs, and one run from a random
# two-state start of the design
POPPY_OUT := $(BUILD)/poppy
POPPY_SRC := -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F) $(DV_CHK) $(filter-out %.vlt,$(DV_TB_FILES))
POPPY_RUNS := $(foreach p,$(DV_PROGRAMS),$(p)_p1) $(addprefix p_,$(DV_DIRECTED_RUNS)) loops_random_start

define poppy_run
$(POPPY_OUT)/$(1).result: $(DV_OUT)/prog/$(2).gold $(DV_TB_FILES) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/chk/*.sv)
	@mkdir -p $(POPPY_OUT)
	@timeout 600 $(POPPY) sim $(POPPY_SRC) --top lfe_tb_top --seed $(3) $(4) +name=$(1) \
	  +stream=$(DV_OUT)/prog/$(2).gold +image=$(DV_OUT)/prog/$(2).img $(5) \
	  > $(POPPY_OUT)/$(1).log 2>&1 \
	  && grep -q "^TEST PASSED $(1)$$$$" $(POPPY_OUT)/$(1).log \
	  && echo "$(1) PASS" > $$@ || echo "$(1) FAIL" > $$@
	@cat $$@
endef

$(foreach p,$(DV_PROGRAMS),$(eval $(call poppy_run,$(p)_p1,$(p),1,,)))
$(foreach r,$(DV_DIRECTED_RUNS),$(eval $(call poppy_run,p_$(r),$(DV_PROG_$(r)),7,,$(DV_ARGS_$(r)))))
$(eval $(call poppy_run,loops_random_start,loops,3,--two-state=random:3 --two-state-module lfe_top,))

POPPY_RESULTS := $(foreach r,$(POPPY_RUNS),$(POPPY_OUT)/$(r).result)

.PHONY: test-sim2
test-sim2: $(POPPY_RESULTS)
	$(PYTHON) $(DV_DIR)/scripts/summary.py --known README.md $(POPPY_RESULTS)
