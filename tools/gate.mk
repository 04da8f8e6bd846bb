# GATE-LEVEL RUNS: one golden-stream program on the synthesized netlist of the whole design
# in Poppy, with the macro models and the ASAP7 cell models where the platform keeps them.
# Too long for CI.

GATE_OUT := $(BUILD)/gate
GATE_PROGRAM ?= loops
GATE_SEED ?= 5
GATE_TIMEOUT ?= 7200
GATE_THREADS ?= 2
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v

# A netlist given as GATE_NETLIST (such as build/synth/lfe_top.v of make synth) is run as it is,
# so that the runs need no second whole-design synthesis. It must be newer than the RTL.
GATE_NETLIST ?=
GATE_OWN_NETLIST := $(GATE_OUT)/lfe_top.v
GATE_RUN_NETLIST := $(or $(GATE_NETLIST),$(GATE_OWN_NETLIST))
GATE_RTL := $(RTL_F) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh) syn/lfe_top.sdc

# The observation points and the bound checkers read nets inside the units, which the
# netlist does not keep, so the history and return-stack checks are off in these runs.
GATE_DEFINES := +define+LFE_TB_NO_OBS +define+LFE_TB_COUNTERS
GATE_SRC := -I$(RTL_DIR) $(GATE_CELLS) -F $(SIM_F) $(GATE_RUN_NETLIST) $(filter-out %.vlt,$(DV_TB_FILES))

ifneq ($(GATE_NETLIST),)
$(GATE_NETLIST): $(GATE_RTL)
	@echo "gate-sim: $@ is missing or older than the RTL, so synthesize it again"; exit 2
endif

$(GATE_OWN_NETLIST): $(GATE_RTL)
	@mkdir -p $(GATE_OUT)
	timeout $(SYNTH_TIMEOUT) $(GATESYN) --top $(TOP) \
	  $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --sdc syn/lfe_top.sdc \
	  --same-polarity --mem-max-bits $(SYNTH_MEMORY_MAX_BITS) --threads $(PNR_CORES) \
	  --stat $(GATE_OUT)/cells.txt -o $@.tmp -I$(RTL_DIR) -F $(RTL_F) \
	  > $(GATE_OUT)/synth.log 2>&1 || { tail -20 $(GATE_OUT)/synth.log; exit 2; }
	mv $@.tmp $@

# Full golden-stream check from a random two-state start of the netlist.
$(GATE_OUT)/$(GATE_PROGRAM)_random.result: $(GATE_RUN_NETLIST) $(DV_OUT)/prog/$(GATE_PROGRAM).gold $(DV_TB_FILES)
	@mkdir -p $(GATE_OUT)
	@timeout $(GATE_TIMEOUT) $(POPPY) sim $(GATE_SRC) $(GATE_DEFINES) --top lfe_tb_top \
	  --seed $(GATE_SEED) -nospecify --two-state=random:$(GATE_SEED) --two-state-module $(TOP) \
	  --two-state-fast --threads $(GATE_THREADS) \
	  +name=gate_$(GATE_PROGRAM) +stream=$(DV_OUT)/prog/$(GATE_PROGRAM).gold \
	  +image=$(DV_OUT)/prog/$(GATE_PROGRAM).img > $(GATE_OUT)/$(GATE_PROGRAM)_random.log 2>&1 \
	  && grep -q "^TEST PASSED gate_$(GATE_PROGRAM)$$" $(GATE_OUT)/$(GATE_PROGRAM)_random.log \
	  && echo "gate_$(GATE_PROGRAM) random two-state start PASS" > $@ \
	  || echo "gate_$(GATE_PROGRAM) random two-state start FAIL" > $@
	@cat $@

# Reset from X: every control output known once reset is released.
$(GATE_OUT)/reset_from_x.result: $(GATE_RUN_NETLIST) $(DV_OUT)/prog/$(GATE_PROGRAM).gold $(DV_TB_FILES) dv/gate/lfe_reset_check.sv
	@mkdir -p $(GATE_OUT)
	@timeout $(GATE_TIMEOUT) $(POPPY) sim $(GATE_SRC) dv/gate/lfe_reset_check.sv $(GATE_DEFINES) \
	  --top lfe_tb_top --top lfe_reset_check --seed $(GATE_SEED) -nospecify \
	  +name=gate_reset +stream=$(DV_OUT)/prog/$(GATE_PROGRAM).gold \
	  +image=$(DV_OUT)/prog/$(GATE_PROGRAM).img > $(GATE_OUT)/reset_from_x.log 2>&1; \
	grep -q "^RESET CHECK PASSED" $(GATE_OUT)/reset_from_x.log \
	  && ! grep -q "^RESET CHECK FAILED" $(GATE_OUT)/reset_from_x.log \
	  && echo "gate reset from X PASS" > $@ || echo "gate reset from X FAIL" > $@
	@cat $@

.PHONY: gate-sim
gate-sim: $(GATE_OUT)/$(GATE_PROGRAM)_random.result $(GATE_OUT)/reset_from_x.result
	@! grep -h FAIL $^
