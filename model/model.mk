# MODEL CHECKING
# The pipeline model runs twice: at its own size, and at two sets of one way
# with three lines, the smallest size at which an install and an
# invalidation probe can kill two locations in one cycle.

MODEL_SRC := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= $(if $(BUILD),$(BUILD),build)/model
MODEL_TIMEOUT ?= 1200
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_THREADS ?= 4
MODEL_RUNS := lfe_fill_msg lfe_fill_pipe lfe_fill_pipe_split

MODEL_SPLIT_SIZES := -e 's/^  SETS: 1;/  SETS: 2;/' \
                     -e 's/^  WAYS: 2;/  WAYS: 1;/' \
                     -e 's/^  LINES: 2;/  LINES: 3;/' \
                     -e 's/^  MAX_STORES: 2;/  MAX_STORES: 1;/'

.PHONY: model

model: $(addprefix $(MODEL_BUILD)/,$(MODEL_RUNS))
	@set -e; \
	for run in $(MODEL_RUNS); do \
	  log=$(MODEL_BUILD)/$$run.log; \
	  start=$$(date +%s); \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$run > $$log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $$log | tail -n 1); \
	  if [ $$status -eq 124 ]; then \
	    echo "$$run: FAILED, no result after $(MODEL_TIMEOUT) s (see $$log)"; exit 1; \
	  elif [ $$status -ne 0 ] || ! grep -q 'No error found' $$log; then \
	    echo "$$run: FAILED, status $$status (see $$log)"; exit 1; \
	  fi; \
	  echo "$$run: no error, $$states, $$seconds s"; \
	done

.PRECIOUS: $(MODEL_BUILD)/%.c

$(MODEL_BUILD):
	mkdir -p $@

$(MODEL_BUILD)/lfe_fill_msg.m: $(MODEL_SRC)/lfe_fill_msg.m | $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/lfe_fill_pipe.m: $(MODEL_SRC)/lfe_fill_pipe.m | $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/lfe_fill_pipe_split.m: $(MODEL_SRC)/lfe_fill_pipe.m | $(MODEL_BUILD)
	sed $(MODEL_SPLIT_SIZES) $< > $@.tmp
	test $$(grep -c -e '^  SETS: 2;' -e '^  WAYS: 1;' -e '^  LINES: 3;' \
	  -e '^  MAX_STORES: 1;' $@.tmp) -eq 4
	mv $@.tmp $@

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	rumur --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread
