# Equivalence proofs of the planted faults that no test can catch, each on a copy of its unit.

PYTHON ?= python3
EQUIV_DIR := dv/mutants/equiv
EQUIV_TIMEOUT ?= 600

.PHONY: mutants-equiv

# Each proof is stopped after EQUIV_TIMEOUT seconds, and a proof that fails or is stopped fails
# the target.
mutants-equiv:
	$(PYTHON) $(EQUIV_DIR)/prove.py --rtl $(RTL_DIR) --build $(abspath $(BUILD))/mutants-equiv \
	  --timeout $(EQUIV_TIMEOUT)
