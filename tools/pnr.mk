# LAYOUT: each unit synthesized on its own, then placed and routed by laypnr in the stock
# OpenROAD flow with syn/config.mk. The run is too long for CI, so ci does not depend on it.

LAYPNR ?= /usr/local/bin/laypnr
PNR_OUT := $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
PNR_TIMEOUT ?= 5400
PNR_CONFIG := $(abspath syn/config.mk)
PNR_ALL_UNITS := lfe_regs lfe_uopq lfe_predecode lfe_itlb lfe_decode lfe_fseq lfe_tfill \
  lfe_tcache lfe_icache lfe_ftq lfe_npc
# Next-PC select and the trace cache are laid out by their sub-units (the predictor tables, the
# return stack and the P1 logic, and the trace lookup, selection and write logic). The glue of
# next-PC select, with lfe_hist and every lfe_npc_ module but lfe_npc_p1, is laid out as
# lfe_npc_glue. The whole trace cache is laid out too, for its macros.
PNR_NPC_PARTS := lfe_btb lfe_tage lfe_itt lfe_ubtb lfe_ras lfe_npc_p1
PNR_TCACHE_PARTS := lfe_tcache_lookup lfe_tcache_select lfe_tcache_write
PNR_PARTS := $(PNR_NPC_PARTS) $(PNR_TCACHE_PARTS)
PNR_UNITS ?= $(PNR_NPC_PARTS) lfe_npc_glue lfe_tcache lfe_ftq $(PNR_TCACHE_PARTS) lfe_uopq \
  lfe_tfill lfe_icache lfe_itlb lfe_predecode lfe_fseq lfe_regs lfe_decode

# The FTQ is laid out at half its depth (24 entries, a 5-bit index), which halves its cells and
# takes one level off its entry reads.
PNR_PARAMS_lfe_ftq := DEPTH=24 IDX_W=5

# The whole trace cache's clock tree is held to 50 ps of skew. Unbounded, laypnr's tree builder
# spent 392 ps of skew on timing, with the tag RAMs' clocks early and most registers' late,
# and the hold repair that followed ran out of buffers and cost setup on the port paths into
# the RAMs. CTS_ARGS replaces the flow's whole argument list, so the flow's two are repeated.
PNR_CTS_ARGS_lfe_tcache := -sink_clustering_enable -repair_clock_nets -max_skew 50

# The FTQ's entries are flops by design, as in make synth.
UNIT_MEMORY_MAX_BITS ?= $(SYNTH_MEMORY_MAX_BITS)

UNIT_SYNTH_FLAGS = $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --same-polarity \
  --mem-max-bits $(UNIT_MEMORY_MAX_BITS) --threads $(PNR_CORES)

# UNIT SYNTHESIS AND LAYOUT
# Each unit has its own synthesis and flow folders. The stages folder guides the equivalence
# check of the same netlist. One unit runs at a time, on PNR_CORES cores. This file holds the
# units' options, so a change to it synthesizes and lays out every unit again.
PNR_MK := tools/pnr.mk

define pnr_synth
$(PNR_OUT)/$(1)/synth/net/$(1).v: $(RTL_F) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh) syn/lfe_unit.sdc \
  $(PNR_MK)
	@rm -rf $(PNR_OUT)/$(1)/synth && mkdir -p $(PNR_OUT)/$(1)/synth/net
	timeout $(SYNTH_TIMEOUT) $(GATESYN) --top $(1) $(UNIT_SYNTH_FLAGS) --sdc syn/lfe_unit.sdc \
	  $(addprefix -G,$(PNR_PARAMS_$(1))) --stages $(PNR_OUT)/$(1)/synth/net/stages --stat $(PNR_OUT)/$(1)/synth/cells.txt \
	  -o $$@ -I$(RTL_DIR) -F $(RTL_F) > $(PNR_OUT)/$(1)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_OUT)/$(1)/synth/synth.log; rm -f $$@; exit 2; }
endef

define pnr_unit
PNR_FINAL_$(1) := $(PNR_OUT)/$(1)/flow/results/asap7/lfe/base/6_final.v

$$(PNR_FINAL_$(1)): $(PNR_OUT)/$(1)/synth/net/$(1).v $(PNR_CONFIG) syn/lfe_unit.sdc syn/signoff.tcl \
  syn/reset_timing.tcl $(PNR_MK) \
  $(if $(wildcard syn/floorplan/$(1).tcl),syn/floorplan/$(1).tcl syn/floorplan/macros.tcl) \
  $(wildcard syn/eco/$(1)_hold.tcl)
	@rm -rf $(PNR_OUT)/$(1)/flow && mkdir -p $(PNR_OUT)/$(1)/flow
	cd $(PNR_OUT)/$(1)/flow && timeout $(PNR_TIMEOUT) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(PNR_OUT))/$(1)/flow \
	  LFE_UNIT=$(1) LFE_NETLIST=$(abspath $(PNR_OUT))/$(1)/synth/net/$(1).v \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) TMPDIR=/tmp \
	  $(if $(PNR_CTS_ARGS_$(1)),CTS_ARGS='$(PNR_CTS_ARGS_$(1))') \
	  > $(PNR_OUT)/$(1)/flow.log 2>&1 || { tail -30 $(PNR_OUT)/$(1)/flow.log; rm -f $$@; exit 2; }

.PHONY: pnr-$(1)
pnr-$(1): $$(PNR_FINAL_$(1))
endef
$(foreach unit,$(PNR_ALL_UNITS) $(PNR_PARTS),$(eval $(call pnr_synth,$(unit))))
$(foreach unit,$(PNR_ALL_UNITS) $(PNR_PARTS) lfe_npc_glue,$(eval $(call pnr_unit,$(unit))))

# GLUE OF NEXT-PC SELECT
# Synthesized with the parts as black boxes, whose pins syn/glue.tcl then turns into ports.
PNR_GLUE_DIR := $(PNR_OUT)/lfe_npc_glue/synth
YOSYS ?= yosys

$(PNR_GLUE_DIR)/net/lfe_npc_glue.v: $(RTL_F) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh) syn/lfe_unit.sdc syn/glue.tcl \
  $(PNR_MK)
	@rm -rf $(PNR_GLUE_DIR) && mkdir -p $(PNR_GLUE_DIR)/net
	timeout $(SYNTH_TIMEOUT) $(GATESYN) --top lfe_npc $(UNIT_SYNTH_FLAGS) --sdc syn/lfe_unit.sdc \
	  $(foreach part,$(PNR_NPC_PARTS),--blackbox $(part)) --stat $(PNR_GLUE_DIR)/boxed_cells.txt \
	  -o $(PNR_GLUE_DIR)/boxed.v -I$(RTL_DIR) -F $(RTL_F) > $(PNR_GLUE_DIR)/synth.log 2>&1 \
	  || { tail -20 $(PNR_GLUE_DIR)/synth.log; exit 2; }
	LFE_GLUE_TOP=lfe_npc LFE_GLUE_NAME=lfe_npc_glue LFE_GLUE_PARTS="$(PNR_NPC_PARTS)" \
	  LFE_GLUE_LIBS="$(SYNTH_CELL_LIBS)" LFE_GLUE_RTL=$(abspath $(RTL_DIR)) \
	  LFE_GLUE_IN=$(PNR_GLUE_DIR)/boxed.v LFE_GLUE_OUT=$@ LFE_GLUE_STAT=$(PNR_GLUE_DIR)/cells.txt \
	  TMPDIR=/tmp timeout 900 $(YOSYS) -q -l $(PNR_GLUE_DIR)/glue.log -c syn/glue.tcl > /dev/null 2>&1 \
	  || { tail -20 $(PNR_GLUE_DIR)/glue.log; rm -f $@; exit 2; }
	printf '%s\n' $(PNR_NPC_PARTS) > $(PNR_GLUE_DIR)/net/parts.txt

.PHONY: pnr
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=2; done; \
	$(PYTHON) syn/pnr_summary.py --out $(PNR_OUT) --units "$(PNR_UNITS)" --rtl $(RTL_DIR) \
	  --top $(TOP) || status=2; \
	exit $$status
