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
