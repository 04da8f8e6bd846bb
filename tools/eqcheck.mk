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
# $(1) check name, $(2) unit, $(3) netlist
define eq_check
$(EQ_OUT)/$(1)/result: $(3)
	@rm -rf $(EQ_OUT)/$(1) && mkdir -p $(EQ_OUT)/$(1)/in
	@cp $(3) $(EQ_OUT)/$(1)/in/net.v
	@cp -r $(PNR_OUT)/$(2)/synth/net/stages $(EQ_OUT)/$(1)/in/stages
	@$(GATESYN) ref --top $(2) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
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

$(foreach unit,$(EQ_UNITS),$(eval $(call eq_check,$(unit),$(unit),$(PNR_OUT)/$(unit)/synth/net/$(unit).v)))
$(foreach unit,$(EQ_ROUTED_UNITS),$(eval $(call eq_check,$(unit)_routed,$(unit),$$(PNR_FINAL_$(unit)))))

EQ_RESULTS := $(foreach unit,$(EQ_UNITS),$(EQ_OUT)/$(unit)/result) \
  $(foreach unit,$(EQ_ROUTED_UNITS),$(EQ_OUT)/$(unit)_routed/result)

# A routed check needs its unit's layout, which make runs first where it is missing.
.PHONY: eqcheck
eqcheck: $(EQ_RESULTS)
	@cat $(EQ_RESULTS) > $(EQ_OUT)/summary.txt; cat $(EQ_OUT)/summary.txt
	@! grep -v " equivalent$$" $(EQ_OUT)/summary.txt > $(EQ_OUT)/failures.txt \
	  || { echo "eqcheck: failed:"; cat $(EQ_OUT)/failures.txt; exit 2; }
