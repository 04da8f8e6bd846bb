# Proofs in SymbiYosys, run one at a time, each on a staged copy of its sources.

SBY ?= sby
FORMAL_DIR := formal
FORMAL_OUT := $(BUILD)/formal
# make ci runs the proofs beside the tests and the planted faults, which slow each proof up to
# four times, so the limit is well above the longest proof's 200 s on a machine with a load
# near 23.
FORMAL_TIMEOUT ?= 1200

FORMAL_PROOFS := ftq_order tfill_kill tcache_inval predecode_first uopq_first ras_repair \
  npc_redirect fetch_redirect ras_buffer

FORMAL_FILES_ftq_order := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_hist_hash.vh lfe_ras_action.vh \
  lfe_ftq.v)
FORMAL_FILES_tfill_kill := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_hist_hash.vh \
  lfe_tfill_lane.v lfe_tfill_queue.v lfe_tfill.v)
FORMAL_FILES_tcache_inval := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_tcache_desc.vh \
  lfe_ram_1rw.v lfe_tcache_lookup.v lfe_tcache_select.v lfe_tcache_write.v lfe_tcache_read.v \
  lfe_tcache_probe.v lfe_tcache.v)
FORMAL_FILES_tfill_kill += $(FORMAL_DIR)/trace_marks.svh
FORMAL_FILES_tcache_inval += $(FORMAL_DIR)/trace_marks.svh
FORMAL_FILES_predecode_first := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_rvc_expand.v \
  lfe_predecode.v)
FORMAL_FILES_uopq_first := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_uopq.v)
FORMAL_FILES_ras_repair := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_ras_apply.v \
  lfe_ras_find.v lfe_ras.v)
FORMAL_FILES_ras_buffer := $(FORMAL_FILES_ras_repair)

# The redirect-bound proofs take the RAM wrapper's stand-in with free read data.
FORMAL_RAM_FREE := $(addprefix $(FORMAL_DIR)/,free_value.sv ram_free.sv)
FORMAL_FILES_npc_redirect := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_hist_hash.vh lfe_fold.vh \
  lfe_ras_action.vh \
  lfe_tage_hash.v lfe_tage_train.v lfe_tage.v lfe_bank_arb.v lfe_itt.v lfe_btb_update.v \
  lfe_btb.v lfe_ras_find.v lfe_ras_acts.v lfe_ras_apply.v lfe_ras.v lfe_hist.v lfe_npc_p1.v \
  lfe_npc_trn.v lfe_npc_p0.v lfe_npc_learn.v lfe_npc_ring.v lfe_npc_acts.v lfe_npc_ftq.v \
  lfe_ubtb.v lfe_npc.v) $(FORMAL_RAM_FREE)
FORMAL_FILES_fetch_redirect := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_fseq.v lfe_itlb.v \
  lfe_pfetch.v lfe_icache_fill.v lfe_icache.v) $(FORMAL_RAM_FREE)

# The return stack is proved with 8-bit addresses, because 64-bit ones leave the solver
# undecided within the time limit. Only the copy of the defines is changed.
FORMAL_EDIT_ras_repair := sed -i 's/^`define LFE_VA_W .*/`define LFE_VA_W 8/' lfe_defs.vh &&

# The buffer proof runs the return stack with 16 buffer entries behind an FTQ of 4 blocks,
# because at 64 entries behind 48 blocks it was still undecided after 7 minutes in smtbmc and
# 16 in abc pdr. The copies' checkpoint is narrowed to the smaller pointer, and the edits are
# checked.
FORMAL_EDIT_ras_buffer := $(FORMAL_EDIT_ras_repair) \
  sed -i 's/^`define LFE_RAS_CKPT_W .*/`define LFE_RAS_CKPT_W 11/' lfe_defs.vh && \
  grep -q '^`define LFE_RAS_CKPT_W 11$$' lfe_defs.vh && \
  sed -i 's/localparam integer ENTRIES = 64;/localparam integer ENTRIES = 16;/' lfe_ras.v && \
  grep -q 'localparam integer ENTRIES = 16;' lfe_ras.v && \
  sed -i 's/localparam integer IDX_W = 6;/localparam integer IDX_W = 4;/' lfe_ras.v && \
  grep -q 'localparam integer IDX_W = 4;' lfe_ras.v &&

# Next-PC select is proved with a history ring of 512 bits, still longer than the longest
# history (256 bits), because elaborating the update of the full ring takes most of the time.
FORMAL_EDIT_npc_redirect := \
  sed -i 's/^`define LFE_GHIST_LEN .*/`define LFE_GHIST_LEN 512/' lfe_defs.vh && \
  grep -q '^`define LFE_GHIST_LEN 512$$' lfe_defs.vh && \
  sed -i 's/^`define LFE_GHIST_PTR_W .*/`define LFE_GHIST_PTR_W 9/' lfe_defs.vh && \
  grep -q '^`define LFE_GHIST_PTR_W 9$$' lfe_defs.vh &&

# The trace cache is proved with 2 sets of 8 ways, 16-bit addresses and I-cache locations of
# 2 set bits and 1 way bit, and its RAMs as flops. The edits of the copies are checked, so
# that a changed line fails the proof instead of leaving the full size in place.
FORMAL_TC_DEFS := LFE_VA_W=16 LFE_TC_SETS=2 LFE_TC_SET_W=1 LFE_TC_LINES=16 LFE_TC_LINE_W=4 \
  LFE_IC_SET_W=2 LFE_IC_WAY_W=1
FORMAL_EDIT_tcache_inval := \
  $(foreach d,$(FORMAL_TC_DEFS),sed -i 's/^`define $(word 1,$(subst =, ,$(d))) .*/`define $(subst =, ,$(d))/' lfe_defs.vh && \
  grep -q '^`define $(subst =, ,$(d))$$' lfe_defs.vh &&) \
  sed -i 's/^`define LFE_TC_TAG_W .*/`define LFE_TC_TAG_W 14/' lfe_tcache_desc.vh && \
  grep -q '^`define LFE_TC_TAG_W 14$$' lfe_tcache_desc.vh && \
  sed -i 's/FLOP_MAX_BITS = 4096;/FLOP_MAX_BITS = 1 << 20;/' lfe_ram_1rw.v && \
  grep -q 'FLOP_MAX_BITS = 1 << 20;' lfe_ram_1rw.v &&

# A proof passes only when the tool reports PASS within FORMAL_TIMEOUT seconds. A failed,
# undecided, stopped or unreadable run fails the target after every proof has run.
formal_run = rm -rf $(FORMAL_OUT)/$(1) && mkdir -p $(FORMAL_OUT)/$(1) && \
  cp $(FORMAL_FILES_$(1)) $(FORMAL_DIR)/$(1).sv $(FORMAL_DIR)/$(1).sby $(FORMAL_OUT)/$(1)/ && \
  start=$$(date +%s) && \
  (cd $(FORMAL_OUT)/$(1) && $(FORMAL_EDIT_$(1)) timeout $(FORMAL_TIMEOUT) $(SBY) -f $(1).sby > sby.log 2>&1); \
  rc=$$?; secs=$$(( $$(date +%s) - start )); \
  kind=$$(awk '$$1 == "mode" || $$1 == "depth" {printf " %s %s", $$1, $$2}' $(FORMAL_DIR)/$(1).sby); \
  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(FORMAL_OUT)/$(1)/sby.log; then \
    echo "formal $(1):$$kind PASS in $$secs s"; \
  else \
    failed=$$((failed + 1)); \
    echo "formal $(1):$$kind FAIL (exit $$rc after $$secs s, $(FORMAL_OUT)/$(1)/sby.log)"; \
    grep -m 3 "Assert failed\|DONE\|ERROR" $(FORMAL_OUT)/$(1)/sby.log | sed 's/^/  /'; \
  fi;

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_OUT); failed=0; \
	$(foreach proof,$(FORMAL_PROOFS),$(call formal_run,$(proof))) \
	echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs failed"; \
	test $$failed -eq 0
