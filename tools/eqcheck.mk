# EQUIVALENCE: eqcheck proves each unit's synthesized netlist, and the routed netlist of each
# laid-out unit, against its RTL. Only exit 0 passes. Too long for CI.

EQCHECK ?= eqcheck
EQ_OUT := $(BUILD)/eqcheck
EQ_UNITS ?= $(PNR_ALL_UNITS)
EQ_ROUTED_UNITS ?= $(PNR_UNITS)
EQ_BUDGET_S ?= 1800
eq_comma := ,
eq_space := $(eq_empty) $(eq_empty)
EQ_LIB_LIST := $(subst $(eq_space),$(eq_comma) ,$(strip $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)')))

# units without a clock port
EQ_COMBINATIONAL := lfe_decode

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
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  $(if $(filter $(2),$(EQ_COMBINATIONAL)),,echo "clock: ['clk']";) \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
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

# TOP GLUE
# The top is proved with its units as black boxes, compared at their pins, so that the unit
# checks and this one cover the design.
EQ_BOXES := $(foreach unit,$(PNR_ALL_UNITS),--blackbox $(unit))
EQ_TOP_NETLIST := $(EQ_OUT)/top_synth/net/$(TOP).v

$(EQ_TOP_NETLIST): $(RTL_F) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh) $(SYNTH_SDC)
	@rm -rf $(EQ_OUT)/top_synth && mkdir -p $(EQ_OUT)/top_synth/net
	timeout $(SYNTH_TIMEOUT) $(GATESYN) --top $(TOP) $(UNIT_SYNTH_FLAGS) $(EQ_BOXES) \
	  --sdc $(SYNTH_SDC) --stages $(EQ_OUT)/top_synth/net/stages -o $@ \
	  -I$(RTL_DIR) -F $(RTL_F) > $(EQ_OUT)/top_synth/synth.log 2>&1 \
	  || { tail -20 $(EQ_OUT)/top_synth/synth.log; rm -f $@; exit 2; }

$(foreach unit,$(EQ_UNITS),$(eval $(call eq_check,$(unit),$(unit),$(PNR_OUT)/$(unit)/synth/net/$(unit).v,$(PNR_OUT)/$(unit)/synth/net/stages,)))
$(foreach unit,$(EQ_ROUTED_UNITS),$(eval $(call eq_check,$(unit)_routed,$(unit),$$(PNR_FINAL_$(unit)),$(PNR_OUT)/$(unit)/synth/net/stages,)))
$(eval $(call eq_check,$(TOP)_glue,$(TOP),$(EQ_TOP_NETLIST),$(EQ_OUT)/top_synth/net/stages,$(EQ_BOXES)))

EQ_RESULTS := $(EQ_OUT)/$(TOP)_glue/result $(foreach unit,$(EQ_UNITS),$(EQ_OUT)/$(unit)/result) \
  $(foreach unit,$(EQ_ROUTED_UNITS),$(EQ_OUT)/$(unit)_routed/result)

# A routed check needs its unit's layout, which make runs first where it is missing.
.PHONY: eqcheck
eqcheck: $(EQ_RESULTS)
	@cat $(EQ_RESULTS) > $(EQ_OUT)/summary.txt; cat $(EQ_OUT)/summary.txt
	@! grep -v " equivalent$$" $(EQ_OUT)/summary.txt > $(EQ_OUT)/failures.txt \
	  || { echo "eqcheck: failed:"; cat $(EQ_OUT)/failures.txt; exit 2; }
