# EQUIVALENCE: eqcheck proves each unit's synthesized netlist, and the routed netlist of each
# laid-out unit, against its RTL. Only exit 0 passes. Too long for CI.

EQCHECK ?= eqcheck
EQ_OUT := $(BUILD)/eqcheck
# Next-PC select is proved as its laid-out parts and its glue with the parts as black boxes,
# and the FTQ at its full depth as well as at its layout depth.
EQ_WHOLE_UNITS := $(filter-out lfe_npc,$(PNR_ALL_UNITS))
EQ_UNITS ?= $(EQ_WHOLE_UNITS) $(PNR_PARTS)
# The routed glue of next-PC select has the parts' pins as ports, so it has a check of its own
# below.
EQ_ROUTED_UNITS ?= $(filter-out lfe_npc_glue,$(PNR_UNITS))
EQ_BUDGET_S ?= 1800
# The full-depth FTQ gets twice the budget, because it was left undecided at 1,800 s. Under
# 3,600 s it was proved in 1,135 s.
EQ_BUDGET_S_lfe_ftq_full ?= 3600
# The micro-op queue's banks have three rows, so its reference reads x past their end (SV-276),
# where the netlist reads the last row. Its checks take that x as any value, because under
# golden_x free no relation between the registers was found in 1,800 s or in 1,123 s.
EQ_GOLDEN_X_lfe_uopq ?= dont_care
eq_comma := ,
eq_space := $(eq_empty) $(eq_empty)
EQ_LIB_LIST := $(subst $(eq_space),$(eq_comma) ,$(strip $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)')))

# units without a clock port
EQ_COMBINATIONAL := lfe_decode lfe_npc_p1 lfe_tcache_select

# eqcheck refuses inputs in its working folder and paths through links, so each check runs
# in the real folder $(EQ_OUT)/NAME with its inputs one folder below.
# $(1) check name, $(2) module, $(3) netlist, $(4) stages folder, $(5) more reference options
define eq_check
$(EQ_OUT)/$(1)/result: $(3)
	@rm -rf $(EQ_OUT)/$(1) && mkdir -p $(EQ_OUT)/$(1)/in
	@cp $(3) $(EQ_OUT)/$(1)/in/net.v
	@cp -r $(4) $(EQ_OUT)/$(1)/in/stages
	@$(GATESYN) ref --top $(2) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) $(5) \
	  -o $(EQ_OUT)/$(1)/in/ref.v --findings $(EQ_OUT)/$(1)/in/findings.txt \
	  -I$(RTL_DIR) -F $(RTL_F) > $(EQ_OUT)/$(1)/ref.log 2>&1 \
	  || { echo "$(1) REFUSED (no reference)" > $$@; cat $$@; exit 0; }
	@cd $$$$(readlink -f $(EQ_OUT)/$(1)) && { \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(2)'"; \
	  echo "verilog_design2_top: '$(2)'"; \
	  echo "liberty_files: [$(EQ_LIB_LIST)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(or $(EQ_GOLDEN_X_$(2)),free)"; \
	  echo "coarse_cells: true"; \
	  $(if $(filter $(2),$(EQ_COMBINATIONAL)),,echo "clock: ['clk']";) \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(or $(EQ_BUDGET_S_$(1)),$(EQ_BUDGET_S))"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  } > job.yaml && { $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$$$?; \
	  case $$$$status in \
	    0) verdict="equivalent" ;; \
	    1) verdict="NOT EQUIVALENT" ;; \
	    2) verdict="UNDECIDED" ;; \
	    *) verdict="REFUSED (exit $$$$status)" ;; \
	  esac; echo "$(1) $$$$verdict" > result; cat result; }
endef

# GLUE AND FULL-SIZE NETLISTS
# The top is proved with its units as black boxes, compared at their pins, so that the unit
# checks and this one cover the design. Next-PC select is proved the same way over its parts.
# $(1) check name, $(2) module, $(3) synthesis options, $(4) constraints
define eq_synth
$(EQ_OUT)/$(1)_synth/net/$(2).v: $(RTL_F) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh) $(4)
	@rm -rf $(EQ_OUT)/$(1)_synth && mkdir -p $(EQ_OUT)/$(1)_synth/net
	timeout $(SYNTH_TIMEOUT) $(GATESYN) --top $(2) $(UNIT_SYNTH_FLAGS) $(3) \
	  --sdc $(4) --stages $(EQ_OUT)/$(1)_synth/net/stages -o $$@ \
	  -I$(RTL_DIR) -F $(RTL_F) > $(EQ_OUT)/$(1)_synth/synth.log 2>&1 \
	  || { tail -20 $(EQ_OUT)/$(1)_synth/synth.log; rm -f $$@; exit 2; }
endef

EQ_BOXES := $(foreach unit,$(PNR_ALL_UNITS),--blackbox $(unit))
EQ_NPC_BOXES := $(foreach unit,$(PNR_NPC_PARTS),--blackbox $(unit))
# eqcheck refuses an instance with parameters, as synthesis writes the P1 box, so both the
# netlist and the reference name each parameter set of a box instead.
EQ_NPC_GLUE_OPTIONS := $(EQ_NPC_BOXES) --boxes-by-parameters

$(eval $(call eq_synth,$(TOP)_glue,$(TOP),$(EQ_BOXES),$(SYNTH_SDC)))
$(eval $(call eq_synth,lfe_npc_glue,lfe_npc,$(EQ_NPC_GLUE_OPTIONS),syn/lfe_unit.sdc))
$(eval $(call eq_synth,lfe_ftq_full,lfe_ftq,,syn/lfe_unit.sdc))

EQ_GLUE_CHECKS := $(TOP)_glue:$(TOP):EQ_BOXES lfe_npc_glue:lfe_npc:EQ_NPC_GLUE_OPTIONS \
  lfe_ftq_full:lfe_ftq:
eq_word = $(word $(2),$(subst :, ,$(1)))
$(foreach check,$(EQ_GLUE_CHECKS),$(eval $(call eq_check,$(call eq_word,$(check),1),$(call eq_word,$(check),2),$(EQ_OUT)/$(call eq_word,$(check),1)_synth/net/$(call eq_word,$(check),2).v,$(EQ_OUT)/$(call eq_word,$(check),1)_synth/net/stages,$($(call eq_word,$(check),3)))))

# UNIT NETLISTS
$(foreach unit,$(EQ_UNITS),$(eval $(call eq_check,$(unit),$(unit),$(PNR_OUT)/$(unit)/synth/net/$(unit).v,$(PNR_OUT)/$(unit)/synth/net/stages,$(addprefix -G,$(PNR_PARAMS_$(unit))))))
$(foreach unit,$(EQ_ROUTED_UNITS),$(eval $(call eq_check,$(unit)_routed,$(unit),$$(PNR_FINAL_$(unit)),$(PNR_OUT)/$(unit)/synth/net/stages,$(addprefix -G,$(PNR_PARAMS_$(unit))))))

# ROUTED GLUE OF NEXT-PC SELECT
# Its ports are the part pins, so the reference is lfe_npc with the parts as black boxes,
# whose pins syn/glue_ref.tcl turns into ports as syn/glue.tcl did for the layout. The layout
# netlist was synthesized without a stages folder, so the check runs without hints.
EQ_GLUE_ROUTED := $(EQ_OUT)/lfe_npc_glue_routed

$(EQ_GLUE_ROUTED)/result: $(PNR_FINAL_lfe_npc_glue) syn/glue_ref.tcl
	@rm -rf $(EQ_GLUE_ROUTED) && mkdir -p $(EQ_GLUE_ROUTED)/in $(EQ_GLUE_ROUTED)/boxed
	@cp $(PNR_FINAL_lfe_npc_glue) $(EQ_GLUE_ROUTED)/in/net.v
	@$(GATESYN) ref --top lfe_npc $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(EQ_NPC_BOXES) -o $(EQ_GLUE_ROUTED)/boxed/ref.v --findings $(EQ_GLUE_ROUTED)/in/findings.txt \
	  -I$(RTL_DIR) -F $(RTL_F) > $(EQ_GLUE_ROUTED)/ref.log 2>&1 \
	  || { echo "lfe_npc_glue_routed REFUSED (no reference)" > $@; cat $@; exit 0; }
	@LFE_GLUE_TOP=lfe_npc LFE_GLUE_NAME=lfe_npc_glue LFE_GLUE_PARTS="$(PNR_NPC_PARTS)" \
	  LFE_GLUE_BOXES=$(EQ_GLUE_ROUTED)/boxed/ref.v.boxes LFE_GLUE_IN=$(EQ_GLUE_ROUTED)/boxed/ref.v \
	  LFE_GLUE_OUT=$(EQ_GLUE_ROUTED)/in/ref.v TMPDIR=/tmp timeout 900 \
	  $(YOSYS) -q -l $(EQ_GLUE_ROUTED)/glue_ref.log -c syn/glue_ref.tcl > /dev/null 2>&1 \
	  || { echo "lfe_npc_glue_routed REFUSED (no glue reference)" > $@; cat $@; exit 0; }
	@cd $$(readlink -f $(EQ_GLUE_ROUTED)) && { \
	  echo "input_paths: ['in/ref.v', 'in/net.v']"; \
	  echo "verilog_design1_top: 'lfe_npc_glue'"; \
	  echo "verilog_design2_top: 'lfe_npc_glue'"; \
	  echo "liberty_files: [$(EQ_LIB_LIST)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  } > job.yaml && { $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  case $$status in \
	    0) verdict="equivalent" ;; \
	    1) verdict="NOT EQUIVALENT" ;; \
	    2) verdict="UNDECIDED" ;; \
	    *) verdict="REFUSED (exit $$status)" ;; \
	  esac; echo "lfe_npc_glue_routed $$verdict" > result; cat result; }

EQ_RESULTS := $(foreach check,$(EQ_GLUE_CHECKS),$(EQ_OUT)/$(call eq_word,$(check),1)/result) \
  $(foreach unit,$(EQ_UNITS),$(EQ_OUT)/$(unit)/result) \
  $(foreach unit,$(EQ_ROUTED_UNITS),$(EQ_OUT)/$(unit)_routed/result) \
  $(if $(filter lfe_npc_glue,$(PNR_UNITS)),$(EQ_GLUE_ROUTED)/result)

# ONE UNIT
# eqcheck-UNIT proves the unit's synthesized netlist and, for a laid-out unit, its routed one.
define eq_unit_target
.PHONY: eqcheck-$(1)
eqcheck-$(1): $(EQ_OUT)/$(1)/result $(if $(filter $(1),$(EQ_ROUTED_UNITS)),$(EQ_OUT)/$(1)_routed/result)
	@! grep -hv " equivalent$$$$" $$^
endef
$(foreach unit,$(EQ_UNITS),$(eval $(call eq_unit_target,$(unit))))

# The top and full-depth FTQ checks alone, and both checks of next-PC select's glue.
define eq_other_target
.PHONY: eqcheck-$(1)
eqcheck-$(1): $(2)
	@! grep -hv " equivalent$$$$" $$^
endef
$(eval $(call eq_other_target,$(TOP)_glue,$(EQ_OUT)/$(TOP)_glue/result))
$(eval $(call eq_other_target,lfe_ftq_full,$(EQ_OUT)/lfe_ftq_full/result))
$(eval $(call eq_other_target,lfe_npc_glue,$(EQ_OUT)/lfe_npc_glue/result $(EQ_GLUE_ROUTED)/result))

# A routed check needs its unit's layout, which make runs first where it is missing.
.PHONY: eqcheck
eqcheck: $(EQ_RESULTS)
	@cat $(EQ_RESULTS) > $(EQ_OUT)/summary.txt; cat $(EQ_OUT)/summary.txt
	@! grep -v " equivalent$$" $(EQ_OUT)/summary.txt > $(EQ_OUT)/failures.txt \
	  || { echo "eqcheck: failed:"; cat $(EQ_OUT)/failures.txt; exit 2; }
