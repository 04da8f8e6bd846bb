# Proofs in SymbiYosys, run one at a time, each on a staged copy of its sources.

SBY ?= sby
FORMAL_DIR := formal
FORMAL_OUT := $(BUILD)/formal
# make ci runs the proofs beside the tests and the planted faults, which slow each proof up to
# four times, so the limit is well above a proof's 80 s on an idle machine.
FORMAL_TIMEOUT ?= 1200

FORMAL_PROOFS := ftq_order tfill_kill ras_repair

FORMAL_FILES_ftq_order := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_hist_hash.vh lfe_ftq.v)
FORMAL_FILES_tfill_kill := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_hist_hash.vh \
  lfe_tfill_lane.v lfe_tfill_queue.v lfe_tfill.v)
FORMAL_FILES_ras_repair := $(addprefix $(RTL_DIR)/,lfe_defs.vh lfe_ras_apply.v \
  lfe_ras_find.v lfe_ras.v)

# The return stack is proved with 8-bit addresses, because 64-bit ones leave the solver
# undecided within the time limit. Only the copy of the defines is changed.
FORMAL_EDIT_ras_repair := sed -i 's/^`define LFE_VA_W .*/`define LFE_VA_W 8/' lfe_defs.vh &&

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
