# Top-level golden-stream tests and measurements.

BUILD ?= build
DV_DIR := dv
DV_OUT := $(BUILD)/top
DV_CASES := $(DV_DIR)/tests/cases

RISCV_CC ?= riscv64-unknown-elf-gcc
SPIKE ?= spike
PYTHON ?= python3
VERILATOR ?= verilator

DV_PROGRAMS := loops switch recursion callloop rvc isa smc sv39 sv48 sv48giant sv39remap
DV_SEEDS := 1 2 3
DV_KERNELS := loops switch recursion callloop rvc

DV_TB_FILES := \
  $(DV_DIR)/tb/lfe_tb.vlt \
  $(DV_DIR)/tb/lfe_tb_pkg.sv \
  $(DV_DIR)/tb/lfe_tb_ref_pkg.sv \
  $(DV_DIR)/tb/lfe_tb_l2.sv \
  $(DV_DIR)/tb/lfe_tb_ptw.sv \
  $(DV_DIR)/tb/lfe_tb_backend.sv \
  $(DV_DIR)/tb/lfe_tb_check.sv \
  $(DV_DIR)/tb/lfe_tb_watchdog.sv \
  $(DV_DIR)/tb/lfe_tb_measure.sv \
  $(DV_DIR)/tb/lfe_tb_top.sv

DV_SIM := $(DV_OUT)/obj/Vlfe_tb_top
DV_CHK ?= -F $(CHK_F)
DV_VFLAGS ?=

# PROGRAMS AND GOLDEN STREAMS
# Spike's boot ROM jumps to the ELF entry, and golden.py drops everything before it.
$(DV_OUT)/prog/%.elf: $(DV_CASES)/%.S $(DV_CASES)/common.h $(DV_CASES)/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) -march=rv64gc -mabi=lp64d -mno-relax -nostdlib -nostartfiles \
	  -T $(DV_CASES)/link.ld -I$(DV_CASES) $< -o $@

$(DV_OUT)/prog/%.gold: $(DV_OUT)/prog/%.elf $(DV_DIR)/scripts/golden.py
	timeout 120 $(SPIKE) --log-commits -l --isa=rv64gc --instructions=2000000 $< \
	  2> $(DV_OUT)/prog/$*.spike.log
	$(PYTHON) $(DV_DIR)/scripts/golden.py --elf $< --log $(DV_OUT)/prog/$*.spike.log \
	  --stream $@.tmp --image $(DV_OUT)/prog/$*.img
	mv $@.tmp $@

.PRECIOUS: $(DV_OUT)/prog/%.elf

DV_GOLDEN := $(foreach p,$(DV_PROGRAMS),$(DV_OUT)/prog/$(p).gold)

# TESTBENCH
$(DV_SIM): $(DV_TB_FILES) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/chk/*.sv $(RTL_DIR)/sim/*.v)
	@mkdir -p $(DV_OUT)/obj
	$(VERILATOR) --binary --assert --timing -j 0 -O2 --top-module lfe_tb_top --timescale 1ns/1ps $(DV_VFLAGS) \
	  -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F) $(DV_CHK) $(DV_TB_FILES) \
	  --Mdir $(DV_OUT)/obj -o Vlfe_tb_top > $(DV_OUT)/obj/build.log 2>&1 \
	  || (tail -40 $(DV_OUT)/obj/build.log; exit 1)

# RUNS
# Each run leaves NAME.log and NAME.result. The knobs of a run follow its program.
DV_RANDOM_RUNS := $(foreach p,$(DV_PROGRAMS),$(foreach s,$(DV_SEEDS),$(p)_s$(s)))
DV_DIRECTED_RUNS := straddle_fault fencei_fill sfence_walk axi_error inval_race reset_traffic \
  sfence_giant sfence_remap
DV_MEASURE_RUNS := $(foreach k,$(DV_KERNELS),measure_$(k) measure_$(k)_tcoff)

dv_program = $(firstword $(subst _, ,$(1)))
dv_seed = $(patsubst s%,%,$(lastword $(subst _, ,$(1))))

DV_ARGS_straddle_fault := +ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0
DV_ARGS_fencei_fill := +fencei_on_fill +fence_per_mille=30
DV_ARGS_sfence_walk := +sfence_on_walk +fence_per_mille=30 +ptw_min=30 +ptw_max=60
DV_ARGS_axi_error := +force_error_first=2 +l2_error_pct=5
DV_ARGS_inval_race := +inval_inflight_pct=50 +inval_per_mille=20
DV_ARGS_reset_traffic := +reset_at=1500 +reset_busy
# Random fences stay off in sfence_giant, because a full flush would also remove a stale
# translation that the program's own sfence.vma is meant to catch.
DV_ARGS_sfence_giant := +ready_pct=70 +interrupt_per_mille=0 +fence_per_mille=0 +ptw_min=5 \
  +ptw_max=30
# They stay off in sfence_remap as well, so that only the program's own sfence.vma by address
# makes a walk stale.
DV_ARGS_sfence_remap := +fence_per_mille=0 +ptw_min=30 +ptw_max=80
DV_PROG_straddle_fault := sv39
DV_PROG_fencei_fill := smc
DV_PROG_sfence_walk := sv39
DV_PROG_axi_error := loops
DV_PROG_inval_race := callloop
DV_PROG_reset_traffic := sv39
DV_PROG_sfence_giant := sv48giant
DV_PROG_sfence_remap := sv39remap

DV_MEASURE_ARGS := +measure +ready_pct=100 +resolve_min=10 +resolve_max=10 +commit_min=20 \
  +commit_max=20 +l2_min=20 +l2_max=20 +ar_ready_pct=100 +beat_gap_pct=0 +ptw_min=20 \
  +ptw_max=20 +ptw_ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0

define dv_run
$(DV_OUT)/runs/$(1).result: $(DV_SIM) $(DV_OUT)/prog/$(2).gold
	@mkdir -p $(DV_OUT)/runs
	@timeout 600 $(DV_SIM) +verilator+seed+$(3) +name=$(1) \
	  +stream=$(DV_OUT)/prog/$(2).gold +image=$(DV_OUT)/prog/$(2).img $(4) \
	  > $(DV_OUT)/runs/$(1).log 2>&1 \
	  && grep -q "^TEST PASSED $(1)$$$$" $(DV_OUT)/runs/$(1).log \
	  && echo "$(1) PASS" > $$@ || echo "$(1) FAIL" > $$@
	@cat $$@
endef

$(foreach r,$(DV_RANDOM_RUNS),$(eval $(call dv_run,$(r),$(call dv_program,$(r)),$(call dv_seed,$(r)),)))
$(foreach r,$(DV_DIRECTED_RUNS),$(eval $(call dv_run,$(r),$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)))))
$(foreach k,$(DV_KERNELS),$(eval $(call dv_run,measure_$(k),$(k),1,$(DV_MEASURE_ARGS))))
$(foreach k,$(DV_KERNELS),$(eval $(call dv_run,measure_$(k)_tcoff,$(k),1,$(DV_MEASURE_ARGS) +tc_disable)))

DV_TEST_RESULTS := $(foreach r,$(DV_RANDOM_RUNS) $(DV_DIRECTED_RUNS),$(DV_OUT)/runs/$(r).result)
DV_MEASURE_RESULTS := $(foreach r,$(DV_MEASURE_RUNS),$(DV_OUT)/runs/$(r).result)

.PHONY: test-top measure dv-golden dv-sim

dv-golden: $(DV_GOLDEN)

dv-sim: $(DV_SIM)

test-top: $(DV_TEST_RESULTS)
	$(PYTHON) $(DV_DIR)/scripts/summary.py --known README.md \
	  $(DV_TEST_RESULTS)

measure: $(DV_MEASURE_RESULTS)
	$(PYTHON) $(DV_DIR)/scripts/summary.py --known README.md \
	  --measure $(DV_OUT)/runs $(DV_MEASURE_RESULTS)
