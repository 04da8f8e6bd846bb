# Steps run by the team's commercial tools: elaboration check and the second simulator.

GATESYN ?= gatesyn
POPPY   ?= poppy

ELAB_MACROS := $(RTL_DIR)/sim/fakeram7_256x256.v $(RTL_DIR)/sim/fakeram7_256x34.v \
  $(RTL_DIR)/sim/fakeram7_64x256.v $(RTL_DIR)/sim/fakeram_512x8.v

# ELABORATION: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(addprefix --ours ,$(ELAB_MACROS)) -I$(RTL_DIR) -F $(RTL_F) \
	  2>&1 | tee $(BUILD)/elab/elab.log; test $${PIPESTATUS[0]} -eq 0

# SECOND SIMULATOR: every program on one seed, the directed and redirect-bound runs, and one run
# from a random two-state start of the design
POPPY_OUT := $(BUILD)/poppy
POPPY_SRC := -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F) $(DV_CHK) $(filter-out %.vlt,$(DV_TB_FILES))
POPPY_RUNS := $(foreach p,$(DV_PROGRAMS),$(p)_p1) $(addprefix p_,$(DV_DIRECTED_RUNS) $(DV_BOUND_RUNS)) \
  $(addprefix p_,$(DV_RING_RUNS)) loops_random_start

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
$(foreach r,$(DV_DIRECTED_RUNS) $(DV_BOUND_RUNS),$(eval $(call poppy_run,p_$(r),$(DV_PROG_$(r)),7,,$(DV_ARGS_$(r)))))
$(foreach s,$(DV_RING_SEEDS),$(eval $(call poppy_run,p_tc_ring_fills_s$(s),$(DV_PROG_tc_ring_fills),$(s),,$(DV_ARGS_tc_ring_fills))))
$(eval $(call poppy_run,loops_random_start,loops,3,--two-state=random:3 --two-state-module lfe_top,))

POPPY_RESULTS := $(foreach r,$(POPPY_RUNS),$(POPPY_OUT)/$(r).result)
DV_SUMMARY_RUNS += $(POPPY_RUNS)

.PHONY: test-sim2
test-sim2: $(POPPY_RESULTS)
	$(DV_SUMMARY) $(POPPY_RESULTS)

# SYNTHESIS: the whole design at the slow corner (ASAP7 SS, RVT), with the macros' Liberty files
# from the platform. The run is too long for CI, so ci does not depend on it.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_OUT := $(BUILD)/synth
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := \
  $(SYNTH_LIB_DIR)/fakeram7_256x256.lib \
  $(SYNTH_LIB_DIR)/fakeram7_256x34.lib \
  $(SYNTH_LIB_DIR)/fakeram7_64x256.lib \
  $(SYNTH_LIB_DIR)/fakeram_512x8.lib
# the platform's own list of cells kept out of synthesis
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SCRIPT ?= tools/synth.tcl
SYNTH_SDC := syn/lfe_top.sdc
# units as instance:module, each kept whole so that its paths can be told apart
SYNTH_UNITS := u_npc:lfe_npc u_ftq:lfe_ftq u_fseq:lfe_fseq u_itlb:lfe_itlb u_icache:lfe_icache \
  u_tcache:lfe_tcache u_tfill:lfe_tfill u_predecode:lfe_predecode u_decode:lfe_decode \
  u_trace_decode:lfe_decode u_uopq:lfe_uopq u_regs:lfe_regs
SYNTH_THREADS ?= 4
# the cell libraries' default_max_transition, in ps
SYNTH_MAX_SLEW ?= 320
# Another seed draws another gate order from the same RTL.
SYNTH_SEED ?= 0
# The two-ahead RTL ran past 1,800 s on two threads of a loaded machine.
SYNTH_TIMEOUT ?= 5400
# The FTQ's entries (48 x 417 bits) are flops by design and lie over the flow's 4,096-bit
# memory limit, so this run raises the limit to build them.
SYNTH_MEMORY_MAX_BITS ?= 32768

.PHONY: synth
synth:
	@rm -rf $(SYNTH_OUT) && mkdir -p $(SYNTH_OUT)
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_SDC) $(RTL_F); do \
	  test -f $$lib || { echo "synth: missing $$lib"; exit 2; }; done
	timeout $(SYNTH_TIMEOUT) $(GATESYN) --run-record $(SYNTH_OUT)/run.json $(SYNTH_SCRIPT) \
	  -top $(TOP) -filelist $(RTL_F) -sdc $(SYNTH_SDC) -out $(SYNTH_OUT) \
	  -cell_libs "$(SYNTH_CELL_LIBS)" -macro_libs "$(SYNTH_MACRO_LIBS)" \
	  -dont_use "$(SYNTH_DONT_USE)" -units "$(SYNTH_UNITS)" \
	  -memory_max_bits $(SYNTH_MEMORY_MAX_BITS) -threads $(SYNTH_THREADS) \
	  -max_slew $(SYNTH_MAX_SLEW) -seed $(SYNTH_SEED) \
	  > $(SYNTH_OUT)/synth.log 2>&1 || { tail -20 $(SYNTH_OUT)/synth.log; exit 2; }
	$(PYTHON) tools/synth_summary.py --out $(SYNTH_OUT) --units "$(SYNTH_UNITS)"
