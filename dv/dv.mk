# Top-level golden-stream tests and measurements.

BUILD ?= build
DV_DIR := dv
DV_OUT := $(BUILD)/top
DV_CASES := $(DV_DIR)/tests/cases

RISCV_CC ?= riscv64-unknown-elf-gcc
SPIKE ?= spike
PYTHON ?= python3
VERILATOR ?= verilator

DV_PROGRAMS := loops switch recursion callloop rvc isa smc sv39 sv48 sv48giant sv39remap \
  sv48remap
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
  $(DV_DIR)/tb/lfe_tb_counters.sv \
  $(DV_DIR)/tb/lfe_tb_cover.sv \
  $(DV_DIR)/tb/lfe_tb_top.sv

# CHECKS THAT WAIT FOR A UNIT
# Each is set to 1 when its unit lands: the return stack's observation point (ras_top and
# ras_depth in u_obs), the full counter set from CYCLES to RENAME_STALLS, and two-ahead
# prediction (two commits per cycle, PAIR_DISABLE, the counters from PAIRS to TC_RD_CONFLICTS
# and the pair observation points). The defines ride on DV_CHK, which both simulators read.
DV_RAS_CHECK ?= 1
DV_COUNTER_CHECK ?= 1
DV_PAIR_CHECK ?= 1
DV_DEFINES := $(if $(filter 1,$(DV_RAS_CHECK)),+define+LFE_TB_RAS_OBS) \
  $(if $(filter 1,$(DV_COUNTER_CHECK)),+define+LFE_TB_COUNTERS) \
  $(if $(filter 1,$(DV_PAIR_CHECK)),+define+LFE_TB_PAIRS)

DV_SIM := $(DV_OUT)/obj/Vlfe_tb_top
DV_CHK ?= -F $(CHK_F)
DV_CHK += $(strip $(DV_DEFINES))
DV_VFLAGS ?=

# PROGRAMS AND GOLDEN STREAMS
# Spike's boot ROM jumps to the ELF entry, and golden.py drops everything before it.
define dv_compile
	@mkdir -p $(@D)
	$(RISCV_CC) -march=rv64gc -mabi=lp64d -mno-relax -nostdlib -nostartfiles \
	  -T $(DV_CASES)/link.ld -I$(DV_CASES) $< -o $@
endef

$(DV_OUT)/prog/%.elf: $(DV_CASES)/%.S $(DV_CASES)/common.h $(DV_CASES)/link.ld
	$(dv_compile)

$(DV_OUT)/prog/%.gold: $(DV_OUT)/prog/%.elf $(DV_DIR)/scripts/golden.py
	timeout 120 $(SPIKE) --log-commits -l --isa=rv64gc --instructions=2000000 $< \
	  2> $(DV_OUT)/prog/$*.spike.log
	$(PYTHON) $(DV_DIR)/scripts/golden.py --elf $< --log $(DV_OUT)/prog/$*.spike.log \
	  --stream $@.tmp --image $(DV_OUT)/prog/$*.img
	mv $@.tmp $@

.PRECIOUS: $(DV_OUT)/prog/%.elf

DV_GOLDEN := $(foreach p,$(DV_PROGRAMS),$(DV_OUT)/prog/$(p).gold)

# TESTBENCH
# The defines are kept in a file that changes only with them, so that flipping a check
# rebuilds the simulation.
DV_DEFINES_STAMP := $(DV_OUT)/obj/defines

$(DV_DEFINES_STAMP): dv-force
	@mkdir -p $(@D)
	@echo '$(strip $(DV_DEFINES))' | cmp -s - $@ || echo '$(strip $(DV_DEFINES))' > $@

.PHONY: dv-force
dv-force:

$(DV_SIM): $(DV_TB_FILES) $(DV_DEFINES_STAMP) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/chk/*.sv $(RTL_DIR)/sim/*.v)
	@mkdir -p $(DV_OUT)/obj
	$(VERILATOR) --binary --assert --timing -j $(VL_JOBS) -O2 --top-module lfe_tb_top --timescale 1ns/1ps $(DV_VFLAGS) \
	  -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F) $(DV_CHK) $(DV_TB_FILES) \
	  --Mdir $(DV_OUT)/obj -o Vlfe_tb_top > $(DV_OUT)/obj/build.log 2>&1 \
	  || (tail -40 $(DV_OUT)/obj/build.log; exit 1)

# RUNS
# Each run leaves NAME.log and NAME.result. The knobs of a run follow its program.
DV_RANDOM_RUNS := $(foreach p,$(DV_PROGRAMS),$(foreach s,$(DV_SEEDS),$(p)_s$(s)))
DV_DIRECTED_RUNS := straddle_fault fencei_fill sfence_walk axi_error inval_race reset_traffic \
  reset_short sfence_giant sfence_remap sfence_remap48 nt_branch_end fence_queued \
  ras_commit_wrap deep_bound ftq_full_taken3 tc_disable_traffic ret_patch ret_straddle \
  ras_cold_site ras_after_site smc_straddle asid_straddle
DV_MEASURE_RUNS := $(foreach k,$(DV_KERNELS),measure_$(k) measure_$(k)_tcoff \
  $(if $(filter 1,$(DV_PAIR_CHECK)),measure_$(k)_pairoff))

dv_program = $(firstword $(subst _, ,$(1)))
dv_seed = $(patsubst s%,%,$(lastword $(subst _, ,$(1))))

DV_ARGS_straddle_fault := +ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0
DV_ARGS_fencei_fill := +fencei_on_fill +fence_per_mille=30
DV_ARGS_sfence_walk := +sfence_on_walk +fence_per_mille=30 +ptw_min=30 +ptw_max=60
DV_ARGS_axi_error := +force_error_first=2 +l2_error_pct=5
DV_ARGS_inval_race := +inval_inflight_pct=50 +inval_per_mille=20
DV_ARGS_reset_traffic := +reset_at=1500 +reset_busy
# Eight resets of one cycle in loops of trace hits, each right after trace reads in two cycles
# running, with random inputs while rst_n is low.
DV_ARGS_reset_short := +reset_at=500 +reset_every=300 +reset_count=8 +reset_length=1 \
  +reset_trace +reset_noise +require_cover=short_reset_trace_read
# Random fences stay off in sfence_giant, because a full flush would also remove a stale
# translation that the program's own sfence.vma is meant to catch.
# The program makes only about thirty redirects, so a quarter of them keep rename ready up to
# their first micro-op, or the run may end with no bound checked.
DV_ARGS_sfence_giant := +ready_pct=70 +interrupt_per_mille=0 +fence_per_mille=0 +ptw_min=5 \
  +ptw_max=30 +redirect_ready_pct=25
# They stay off in sfence_remap as well, so that only the program's own sfence.vma by address
# makes a walk stale.
DV_ARGS_sfence_remap := +fence_per_mille=0 +ptw_min=30 +ptw_max=80 +expect_stale_walk
DV_ARGS_sfence_remap48 := +fence_per_mille=0 +ptw_min=30 +ptw_max=80 +expect_stale_walk
# A not-taken branch at the end of a window block, the next block a stored line, then the
# branch resolved taken. Replays restart fetch inside the cells and invalidations kill the
# line of one cell, so that window blocks and trace blocks alternate.
DV_ARGS_nt_branch_end := +interrupt_per_mille=30 +inval_per_mille=20 +inval_cold_pct=0 \
  +resolve_min=6 +resolve_max=14 +require_cover=nt_end_before_trace
# Random fences on top of the program's own fence.i, resolved late so that the front end
# decodes ahead of each fence and the write queue fills.
DV_ARGS_fence_queued := +fence_per_mille=40 +resolve_min=6 +resolve_max=20 \
  +require_cover=fence_with_queued_line
DV_ARGS_ras_commit_wrap := +commit_min=1 +commit_max=4 +interrupt_per_mille=8 \
  +require_ras_checks +require_cover=return_past_wrap
DV_ARGS_deep_bound := +ready_pct=100 +commit_min=30 +commit_max=60 +interrupt_per_mille=0 \
  +fence_per_mille=0 +require_ras_checks +require_cover=deep_redirect_bound
DV_ARGS_ret_patch := +require_ras_checks
# A return at window offset 30 patched into a straddling jalr, with rename always ready.
DV_ARGS_ret_straddle := +ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0
dv_empty :=
dv_comma := ,
dv_space := $(dv_empty) $(dv_empty)
DV_COLD_COVERS := cold_window_branch cold_window_at cold_window_at_behind cold_window_after \
  cold_trace_branch cold_trace_at cold_trace_at_behind cold_trace_after
# Commit comes late, so that trace lines and the predictor's own blocks can reach a call site
# before its first block has trained the BTB.
DV_ARGS_ras_cold_site := +cold_redirect_pct=100 +commit_min=20 +commit_max=60 +require_ras_checks \
  +require_cover=$(subst $(dv_space),$(dv_comma),$(strip $(DV_COLD_COVERS)))
DV_ARGS_ras_after_site := +cold_redirect_pct=100 +after_at_site +commit_min=20 +commit_max=60 \
  +require_ras_checks +require_cover=cold_window_after_site,cold_trace_after_site
# Rename is held long enough for the FTQ to fill, and replays then name the oldest entry.
DV_ARGS_ftq_full_taken3 := +ready_pct=100 +stall_every=200 +stall_length=120 \
  +interrupt_per_mille=40 +fence_per_mille=0 +require_cover=oldest_repair_full_taken3
DV_ARGS_tc_disable_traffic := +tc_toggle_per_mille=3 +fence_per_mille=0 \
  +require_cover=tc_disable_hot
# A block at window offset 30 whose first instruction changes length between calls, by a store
# and fence.i or by a switch of address space. Rename stays ready, so that each first call after
# the change is held to the redirect bound.
DV_ARGS_smc_straddle := +ready_pct=100 +interrupt_per_mille=0
DV_ARGS_asid_straddle := +ready_pct=100 +interrupt_per_mille=0
DV_PROG_nt_branch_end := ntbranch
DV_PROG_fence_queued := fencequeue
DV_PROG_ras_commit_wrap := raswrap
DV_PROG_deep_bound := deeprec
DV_PROG_ret_patch := retpatch
DV_PROG_ret_straddle := retjalr
DV_PROG_ras_cold_site := rascold
DV_PROG_ras_after_site := rascold
DV_PROG_ftq_full_taken3 := taken3
DV_PROG_smc_straddle := smclength
DV_PROG_asid_straddle := asidlength
DV_PROG_tc_disable_traffic := chicken
DV_PROG_straddle_fault := sv39
DV_PROG_fencei_fill := smc
DV_PROG_sfence_walk := sv39
DV_PROG_axi_error := loops
DV_PROG_inval_race := callloop
DV_PROG_reset_traffic := sv39
DV_PROG_reset_short := callloop
DV_PROG_sfence_giant := sv48giant
DV_PROG_sfence_remap := sv39remap
DV_PROG_sfence_remap48 := sv48remap

# TRACE-CACHE RUNS
# They drive the trace cache's hard cases and join test-top when DV_TRACE_IN_TOP is set to 1
# as the trace cache lands. Each requires the cover that shows, from the ports, that its
# situation was reached. Every directed run also has a variant that toggles TC_DISABLE at
# random points.
DV_TRACE_IN_TOP ?= 1
DV_TRACE_DIRECTED := tc_partial tc_redirect_fill tc_fencei_fill tc_inval_smc tc_inval_remote \
  tc_sfence_f0 tc_way_rewrite tc_tag_first tc_name_mismatch tc_callloop tc_ras_recursion \
  tc_ras_callloop
DV_TCTOGGLE_ARGS := +tc_toggle_per_mille=5
# The call-heavy runs also go with the trace cache off throughout.
DV_TRACE_TCOFF := tc_callloop tc_ras_recursion tc_ras_callloop
DV_TRACE_RUNS := $(DV_TRACE_DIRECTED) \
  $(addsuffix _tctoggle,$(DV_DIRECTED_RUNS) $(DV_TRACE_DIRECTED)) \
  $(addsuffix _tcoff,$(DV_TRACE_TCOFF))

DV_ARGS_tc_partial := +interrupt_per_mille=0 +require_cover=second_branch_redirect
DV_ARGS_tc_redirect_fill := +redirect_meet_pct=100 +require_cover=redirect_meets_line_end
DV_ARGS_tc_fencei_fill := +fencei_on_fill +fence_per_mille=20 +fence_kind=1 \
  +inval_per_mille=30 +inval_cold_pct=0 +require_cover=fencei_fill_hot_lines
DV_ARGS_tc_inval_smc := +inval_per_mille=40 +inval_cold_pct=0 \
  +require_cover=inval_of_delivering_line
DV_ARGS_tc_inval_remote := +remote_patch +inval_per_mille=20 +inval_cold_pct=0 \
  +require_cover=remote_patch,inval_of_delivering_line
# Each sfence.vma waits for a fill in flight, so that fetch is still missing when it is taken.
DV_ARGS_tc_sfence_f0 := +fence_per_mille=120 +fence_kind=2 +sfence_on_fill +inval_per_mille=40 \
  +inval_cold_pct=0 +require_cover=sfence_then_fill
DV_ARGS_tc_way_rewrite := +ready_pct=100 +stall_every=200 +stall_length=80 \
  +require_cover=alias_start
DV_ARGS_tc_tag_first := +interrupt_per_mille=40 +require_cover=redirect_after_line_end
DV_ARGS_tc_name_mismatch := +ready_pct=100 +stall_every=150 +stall_length=100 \
  +inval_per_mille=40 +inval_cold_pct=0 \
  +require_cover=alias_start,inval_of_delivering_line
# Random fences stay off in tc_callloop, because a fence clears every trace line and the
# override limit of its hot phase counts each line once.
DV_ARGS_tc_callloop := +fence_per_mille=0 +require_ras_checks +override_check
DV_ARGS_tc_ras_recursion := +require_ras_checks
DV_ARGS_tc_ras_callloop := +require_ras_checks
DV_PROG_tc_partial := tcbranch
DV_PROG_tc_redirect_fill := tcbranch
DV_PROG_tc_fencei_fill := tcbranch
DV_PROG_tc_inval_smc := tcsmc
DV_PROG_tc_inval_remote := tcremote
DV_PROG_tc_sfence_f0 := sv39
DV_PROG_tc_way_rewrite := tcalias
DV_PROG_tc_tag_first := tcbranch
DV_PROG_tc_name_mismatch := tcalias
DV_PROG_tc_callloop := tccall
DV_PROG_tc_ras_recursion := recursion
DV_PROG_tc_ras_callloop := callloop

DV_MEASURE_ARGS := +measure +pair_enable +ready_pct=100 +resolve_min=10 +resolve_max=10 +commit_min=20 \
  +commit_max=20 +l2_min=20 +l2_max=20 +ar_ready_pct=100 +beat_gap_pct=0 +ptw_min=20 \
  +ptw_max=20 +ptw_ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0

define dv_run
$(DV_OUT)/runs/$(1).result: $(DV_SIM) $(DV_OUT)/prog/$(2).gold
	@mkdir -p $(DV_OUT)/runs
	@timeout 600 $(DV_SIM) +verilator+seed+$(3) +name=$(1) \
	  +stream=$(DV_OUT)/prog/$(2).gold +image=$(DV_OUT)/prog/$(2).img $(4) \
	  $$(call cov_file,$(DV_OUT)/runs/$(1).dat) \
	  > $(DV_OUT)/runs/$(1).log 2>&1 \
	  && grep -q "^TEST PASSED $(1)$$$$" $(DV_OUT)/runs/$(1).log \
	  && echo "$(1) PASS" > $$@ || echo "$(1) FAIL" > $$@
	@cat $$@
endef

$(foreach r,$(DV_RANDOM_RUNS),$(eval $(call dv_run,$(r),$(call dv_program,$(r)),$(call dv_seed,$(r)),)))
$(foreach r,$(DV_DIRECTED_RUNS),$(eval $(call dv_run,$(r),$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)))))
$(foreach r,$(DV_TRACE_DIRECTED),$(eval $(call dv_run,$(r),$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)))))
$(foreach r,$(DV_DIRECTED_RUNS) $(DV_TRACE_DIRECTED),$(eval $(call dv_run,$(r)_tctoggle,$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)) $(DV_TCTOGGLE_ARGS))))
$(foreach r,$(DV_TRACE_TCOFF),$(eval $(call dv_run,$(r)_tcoff,$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)) +tc_disable)))
$(foreach k,$(DV_KERNELS),$(eval $(call dv_run,measure_$(k),$(k),1,$(DV_MEASURE_ARGS))))
$(foreach k,$(DV_KERNELS),$(eval $(call dv_run,measure_$(k)_tcoff,$(k),1,$(DV_MEASURE_ARGS) +tc_disable)))
$(foreach k,$(DV_KERNELS),$(eval $(call dv_run,measure_$(k)_pairoff,$(k),1,$(DV_MEASURE_ARGS) +pair_disable)))

# REDIRECT-BOUND RUNS
# Cases of the redirect bound on code larger than the I-cache, each required to reach its
# cover. In tc_clear_install a Branch redirect to a trace block is followed by writes that set
# TC_DISABLE at +2 and clear it at +6, and the beats of the fills in flight are held until +6,
# so that their installs come as fetch restarts the block. tc_clear_three_fills makes the same
# writes with longer fills, whose last beats come one per edge from +7, +8 or +9, so that three
# installs in a row meet the restart. In fence_four_reads fence.i waits until three reads are
# out, so that the fetch behind it takes the fourth buffer before the After redirect, and the
# first last beat among the four comes 4 cycles after it. They have no toggle variants, because
# a random CTRL write would move the writes that they place.
DV_BOUND_RUNS := tc_clear_install tc_clear_three_fills fence_four_reads
DV_ARGS_tc_clear_install := +ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0 \
  +resolve_min=2 +resolve_max=8 +l2_min=6 +l2_max=20 +ar_ready_pct=100 +beat_gap_pct=0 \
  +tc_pulse_set=2 +tc_pulse_clear=6 +tc_pulse_beats=6 +require_cover=tc_clear_meets_install
DV_ARGS_fence_four_reads := +ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=20 \
  +fence_kind=1 +fencei_on_reads=3 +l2_min=30 +l2_max=60 +ar_ready_pct=100 +beat_gap_pct=0 \
  +fence_beat_at=4 +require_cover=redirect_four_reads_out
DV_ARGS_tc_clear_three_fills := +ready_pct=100 +interrupt_per_mille=0 +fence_per_mille=0 \
  +resolve_min=2 +resolve_max=8 +l2_min=20 +l2_max=40 +ar_ready_pct=100 +beat_gap_pct=0 \
  +tc_pulse_set=2 +tc_pulse_clear=6 +tc_pulse_row_min=7 +tc_pulse_row_max=9 \
  +require_cover=tc_clear_meets_three_fills
DV_PROG_tc_clear_install := coldloops
DV_PROG_tc_clear_three_fills := coldloops
DV_PROG_fence_four_reads := coldloops

$(foreach r,$(DV_BOUND_RUNS),$(eval $(call dv_run,$(r),$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)))))

# In tc_ring_fills six blocks in one I-cache set jump round a ring, so that every fill
# replaces a line of it. Half of the micro-ops at slot 0 get an At redirect, so that the target
# is often a trace line built moments before, and the last beats of the fills in flight at each
# redirect come 2 to 4 edges after it, so that an install falls due as the first block's trace
# line is read. Each seed is its own run.
DV_RING_SEEDS := 1 2 3
DV_RING_RUNS := $(foreach s,$(DV_RING_SEEDS),tc_ring_fills_s$(s))
DV_ARGS_tc_ring_fills := +ready_pct=100 +interrupt_per_mille=500 +interrupt_first_slot \
  +fence_per_mille=0 +ar_ready_pct=100 +beat_gap_pct=0 +redirect_beat_min=2 \
  +redirect_beat_max=4 +require_cover=fill_meets_trace_read
DV_PROG_tc_ring_fills := setring

$(foreach s,$(DV_RING_SEEDS),$(eval $(call dv_run,tc_ring_fills_s$(s),$(DV_PROG_tc_ring_fills),$(s),$(DV_ARGS_tc_ring_fills))))

# PAIR RUNS
# They join test-top with DV_PAIR_CHECK. The other runs predict pairs, so every directed run
# has a variant that sets PAIR_DISABLE at the start, and a few write it at random points. The
# FTQ is filled with pairs in ftq_full_pairs, whose covers need pairs, so it has no such variant.
DV_PAIR_DIRECTED := ftq_full_pairs
DV_PAIROFF_ARGS := +pair_disable
DV_PAIRTOGGLE_ARGS := +pair_enable +pair_toggle_per_mille=5
DV_PAIRTOGGLE := ftq_full_taken3 tc_disable_traffic tc_partial tc_callloop ftq_full_pairs
DV_PAIR_RUNS := $(DV_PAIR_DIRECTED) \
  $(addsuffix _pairoff,$(DV_DIRECTED_RUNS) $(DV_TRACE_DIRECTED)) \
  $(addsuffix _pairtoggle,$(DV_PAIRTOGGLE))

# Rename is held 120 cycles in every 200 on a loop of two trace lines, so the FTQ fills with
# pairs, and At redirects then name the older block of the oldest pair and, after the next
# full FTQ, its younger block.
DV_ARGS_ftq_full_pairs := +pair_enable +ready_pct=100 +stall_every=200 +stall_length=120 \
  +interrupt_per_mille=0 +fence_per_mille=0 +pair_redirect +require_ras_checks \
  +require_cover=pair_issued,two_trace_blocks,full_pair_first,full_pair_second
DV_PROG_ftq_full_pairs := pairloop

$(foreach r,$(DV_PAIR_DIRECTED),$(eval $(call dv_run,$(r),$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)))))
$(foreach r,$(DV_DIRECTED_RUNS) $(DV_TRACE_DIRECTED),$(eval $(call dv_run,$(r)_pairoff,$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)) $(DV_PAIROFF_ARGS))))
$(foreach r,$(DV_PAIRTOGGLE),$(eval $(call dv_run,$(r)_pairtoggle,$(DV_PROG_$(r)),7,$(DV_ARGS_$(r)) $(DV_PAIRTOGGLE_ARGS))))

# RANDOM PROGRAMS
# Every line of the seed list holds a seed and the plusargs of its two runs. The programs are
# written by the generator at build time and are not kept in the tree. The list is read once,
# each line joined into one word with colons. rand_N predicts pairs, and rand_N_tctoggle keeps
# them off, as the random programs ran before pairs were on by default.
DV_RAND_LIST := $(DV_CASES)/rand_seeds.txt
DV_RAND_LINES := $(shell awk 'NF { line = $$1; for (i = 2; i <= NF; i++) line = line ":" $$i; \
  print line }' $(DV_RAND_LIST))
DV_RAND_SEEDS := $(foreach l,$(DV_RAND_LINES),$(firstword $(subst :, ,$(l))))
$(foreach l,$(DV_RAND_LINES),$(eval DV_RAND_ARGS_$(firstword $(subst :, ,$(l))) := \
  $(wordlist 2,$(words $(subst :, ,$(l))),$(subst :, ,$(l)))))
DV_RAND_RUNS := $(foreach s,$(DV_RAND_SEEDS),rand_$(s) rand_$(s)_tctoggle)

# Rename stays ready from a quarter of the redirects to their first micro-op, so that every
# seed checks the redirect bound however rarely its own plusargs hold rename ready.
DV_RAND_COMMON_ARGS := +redirect_ready_pct=25
dv_rand_args = $(DV_RAND_ARGS_$(1)) $(DV_RAND_COMMON_ARGS)

$(DV_OUT)/prog/rand_%.S: $(DV_DIR)/scripts/randprog.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $* --output $@

$(DV_OUT)/prog/rand_%.elf: $(DV_OUT)/prog/rand_%.S $(DV_CASES)/common.h $(DV_CASES)/link.ld
	$(dv_compile)

.PRECIOUS: $(DV_OUT)/prog/rand_%.S $(DV_OUT)/prog/rand_%.elf

$(foreach s,$(DV_RAND_SEEDS),$(eval $(call dv_run,rand_$(s),rand_$(s),$(s),$(call dv_rand_args,$(s)))))
$(foreach s,$(DV_RAND_SEEDS),$(eval $(call dv_run,rand_$(s)_tctoggle,rand_$(s),$(s),$(call dv_rand_args,$(s)) $(DV_TCTOGGLE_ARGS) \
  +pair_disable)))

DV_RAND_RESULTS := $(foreach r,$(DV_RAND_RUNS),$(DV_OUT)/runs/$(r).result)
$(DV_RAND_RESULTS): $(DV_RAND_LIST)

DV_TEST_RESULTS := $(foreach r,$(DV_RANDOM_RUNS) $(DV_DIRECTED_RUNS) $(DV_BOUND_RUNS) \
  $(DV_RING_RUNS) \
  $(if $(filter 1,$(DV_TRACE_IN_TOP)),$(DV_TRACE_RUNS)) \
  $(if $(filter 1,$(DV_PAIR_CHECK)),$(DV_PAIR_RUNS)),$(DV_OUT)/runs/$(r).result)
DV_MEASURE_RESULTS := $(foreach r,$(DV_MEASURE_RUNS),$(DV_OUT)/runs/$(r).result)
DV_TRACE_RESULTS := $(foreach r,$(DV_TRACE_RUNS),$(DV_OUT)/runs/$(r).result)
DV_PAIR_RESULTS := $(foreach r,$(DV_PAIR_RUNS),$(DV_OUT)/runs/$(r).result)

# The summary is told every top-level run, so that it can tell a known issue of another target
# from a listed name that no target runs. Other makefiles add the runs of their own targets.
DV_SUMMARY_RUNS = $(notdir $(basename $(DV_TEST_RESULTS) $(DV_RAND_RESULTS) \
  $(DV_MEASURE_RESULTS) $(DV_TRACE_RESULTS) $(DV_PAIR_RESULTS) $(DV_SUITE_TEST_RESULTS) \
  $(DV_SUITE_PAIR_RESULTS) $(DV_SUITE_MEASURE_RESULTS)))
DV_MEASURE_PAIRS = $(if $(filter 1,$(DV_PAIR_CHECK)),--pairs)
DV_SUMMARY = $(PYTHON) $(DV_DIR)/scripts/summary.py --known README.md \
  --defined "$(sort $(DV_SUMMARY_RUNS))"

.PHONY: test-top test-trace test-pair test-rand test-tb measure dv-golden dv-sim

dv-golden: $(DV_GOLDEN)

dv-sim: $(DV_SIM)

test-top: $(DV_TEST_RESULTS)
	$(DV_SUMMARY) $(DV_SUMMARY_ARGS) $(DV_TEST_RESULTS)

test-rand: $(DV_RAND_RESULTS)
	$(DV_SUMMARY) $(DV_RAND_RESULTS)

test-trace: $(DV_TRACE_RESULTS)
	$(DV_SUMMARY) $(DV_TRACE_RESULTS)

test-pair: $(DV_PAIR_RESULTS)
	$(DV_SUMMARY) $(DV_PAIR_RESULTS)

# SELF-TEST OF THE TESTBENCH'S RETURN-STACK MODEL
DV_SELFTEST := $(DV_OUT)/selftest/Vlfe_tb_selftest

$(DV_SELFTEST): $(DV_DIR)/tb/lfe_tb_pkg.sv $(DV_DIR)/tb/lfe_tb_ref_pkg.sv \
  $(DV_DIR)/tb/lfe_tb_selftest.sv
	@mkdir -p $(@D)
	$(VERILATOR) --binary --assert -O1 --top-module lfe_tb_selftest -I$(RTL_DIR) $^ \
	  --Mdir $(@D) -o Vlfe_tb_selftest > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-tb: $(DV_SELFTEST)
	$(DV_SELFTEST) | tee $(DV_OUT)/selftest/selftest.log
	grep -q "^TEST PASSED lfe_tb_selftest$$" $(DV_OUT)/selftest/selftest.log

measure: $(DV_MEASURE_RESULTS)
	$(DV_SUMMARY) --measure $(DV_OUT)/runs --features "$(DV_KERNELS)" $(DV_MEASURE_PAIRS) \
	  $(DV_MEASURE_RESULTS)

# RUN SUBSET
# The planted-fault script makes a few runs of a list at a time by name (DV_ONLY), in the
# order it draws from print-<target>-runs.
.PHONY: dv-only print-test-top-runs print-test-rand-runs print-test-trace-runs \
  print-test-pair-runs

dv-only: $(foreach r,$(DV_ONLY),$(DV_OUT)/runs/$(r).result)
	$(DV_SUMMARY) $^

print-test-top-runs:
	@echo $(notdir $(basename $(DV_TEST_RESULTS)))

print-test-rand-runs:
	@echo $(notdir $(basename $(DV_RAND_RESULTS)))

print-test-trace-runs:
	@echo $(notdir $(basename $(DV_TRACE_RESULTS)))

print-test-pair-runs:
	@echo $(notdir $(basename $(DV_PAIR_RESULTS)))
