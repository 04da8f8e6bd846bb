# INTEGER KERNEL SUITE

DV_SUITE := list matmul lexer crc sort strings hash interp tree bits

DV_SUITE_CFLAGS := -O2 -march=rv64gc -mabi=lp64d -mcmodel=medany -ffreestanding \
  -nostdlib -nostartfiles -Wall -Wextra
DV_SUITE_DEPS := $(DV_CASES)/kernel_start.S $(DV_CASES)/kernel_common.h $(DV_CASES)/common.h \
  $(DV_CASES)/kernel_link.ld

# INPUT_SIZE of the short forms that test-top runs
DV_SUITE_SHORT_list := 96
DV_SUITE_SHORT_matmul := 14
DV_SUITE_SHORT_lexer := 768
DV_SUITE_SHORT_crc := 400
DV_SUITE_SHORT_sort := 400
DV_SUITE_SHORT_strings := 30
DV_SUITE_SHORT_hash := 120
DV_SUITE_SHORT_interp := 1
DV_SUITE_SHORT_tree := 120
DV_SUITE_SHORT_bits := 40

# Logging a full form's commits takes Spike up to two minutes on a loaded machine, so the
# suite's golden streams get a longer time-out than the other programs.
DV_SUITE_SPIKE_TIMEOUT := 600

# The full forms run for a million cycles or more with the trace cache off, past the
# testbench's default cycle budget.
DV_SUITE_MEASURE_ARGS := $(DV_MEASURE_ARGS) +budget=5000000

# PROGRAMS
define dv_suite_program
$(DV_OUT)/prog/kernel_$(1).elf: $(DV_CASES)/kernel_$(1).c $(DV_SUITE_DEPS)
	@mkdir -p $$(@D)
	$(RISCV_CC) $(DV_SUITE_CFLAGS) -T $(DV_CASES)/kernel_link.ld -I$(DV_CASES) \
	  $(DV_CASES)/kernel_start.S $$< -lgcc -o $$@

$(DV_OUT)/prog/kernel_$(1)_short.elf: $(DV_CASES)/kernel_$(1).c $(DV_SUITE_DEPS)
	@mkdir -p $$(@D)
	$(RISCV_CC) $(DV_SUITE_CFLAGS) -DINPUT_SIZE=$(DV_SUITE_SHORT_$(1)) \
	  -T $(DV_CASES)/kernel_link.ld -I$(DV_CASES) $(DV_CASES)/kernel_start.S $$< -lgcc -o $$@
endef

define dv_suite_golden
$(DV_OUT)/prog/$(1).gold: $(DV_OUT)/prog/$(1).elf $(DV_DIR)/scripts/golden.py
	timeout $(DV_SUITE_SPIKE_TIMEOUT) $(SPIKE) --log-commits -l --isa=rv64gc \
	  --instructions=2000000 $$< 2> $(DV_OUT)/prog/$(1).spike.log
	$(PYTHON) $(DV_DIR)/scripts/golden.py --elf $$< --log $(DV_OUT)/prog/$(1).spike.log \
	  --stream $$@.tmp --image $(DV_OUT)/prog/$(1).img
	mv $$@.tmp $$@
endef

$(foreach k,$(DV_SUITE),$(eval $(call dv_suite_program,$(k))))
$(foreach k,$(DV_SUITE),$(eval $(call dv_suite_golden,kernel_$(k))))
$(foreach k,$(DV_SUITE),$(eval $(call dv_suite_golden,kernel_$(k)_short)))

DV_SUITE_GOLDEN := $(foreach k,$(DV_SUITE),$(DV_OUT)/prog/kernel_$(k).gold \
  $(DV_OUT)/prog/kernel_$(k)_short.gold)

# RUNS
$(foreach k,$(DV_SUITE),$(eval $(call dv_run,measure_$(k),kernel_$(k),1, \
  $(DV_SUITE_MEASURE_ARGS))))
$(foreach k,$(DV_SUITE),$(eval $(call dv_run,measure_$(k)_tcoff,kernel_$(k),1, \
  $(DV_SUITE_MEASURE_ARGS) +tc_disable)))
$(foreach k,$(DV_SUITE),$(eval $(call dv_run,suite_$(k),kernel_$(k)_short,1,)))
$(foreach k,$(DV_SUITE),$(eval $(call dv_run,suite_$(k)_tctoggle,kernel_$(k)_short,1, \
  $(DV_TCTOGGLE_ARGS))))
$(foreach k,$(DV_SUITE),$(eval $(call dv_run,measure_$(k)_pairoff,kernel_$(k),1, \
  $(DV_SUITE_MEASURE_ARGS) +pair_disable)))
$(foreach k,$(DV_SUITE),$(eval $(call dv_run,suite_$(k)_pairoff,kernel_$(k)_short,1, \
  $(DV_PAIROFF_ARGS))))

# Two of the kernels that wait most on prediction also write PAIR_DISABLE at random points.
DV_SUITE_PAIRTOGGLE := list interp
$(foreach k,$(DV_SUITE_PAIRTOGGLE),$(eval $(call dv_run,suite_$(k)_pairtoggle,kernel_$(k)_short,1, \
  $(DV_PAIRTOGGLE_ARGS))))

DV_SUITE_MEASURE_RESULTS := $(foreach k,$(DV_SUITE),$(DV_OUT)/runs/measure_$(k).result \
  $(DV_OUT)/runs/measure_$(k)_tcoff.result \
  $(if $(filter 1,$(DV_PAIR_CHECK)),$(DV_OUT)/runs/measure_$(k)_pairoff.result))
DV_SUITE_TEST_RESULTS := $(foreach k,$(DV_SUITE),$(DV_OUT)/runs/suite_$(k).result \
  $(DV_OUT)/runs/suite_$(k)_tctoggle.result)
DV_SUITE_PAIR_RESULTS := $(foreach k,$(DV_SUITE),$(DV_OUT)/runs/suite_$(k)_pairoff.result) \
  $(foreach k,$(DV_SUITE_PAIRTOGGLE),$(DV_OUT)/runs/suite_$(k)_pairtoggle.result)
DV_SUITE_BOUND := $(DV_OUT)/runs/suite_bound.txt

# The targets of dv/dv.mk took their prerequisites when they were read, so the suite's
# results are added to them here as well as to the lists their recipes print.
DV_MEASURE_RESULTS += $(DV_SUITE_MEASURE_RESULTS)
DV_TEST_RESULTS += $(DV_SUITE_TEST_RESULTS) \
  $(if $(filter 1,$(DV_PAIR_CHECK)),$(DV_SUITE_PAIR_RESULTS))
DV_PAIR_RESULTS += $(DV_SUITE_PAIR_RESULTS)

measure: $(DV_SUITE_MEASURE_RESULTS) $(DV_SUITE_BOUND)
test-top: $(DV_SUITE_TEST_RESULTS) $(if $(filter 1,$(DV_PAIR_CHECK)),$(DV_SUITE_PAIR_RESULTS))
test-pair: $(DV_SUITE_PAIR_RESULTS)

# SUITE ALONE
.PHONY: test-suite measure-suite dv-suite-golden

dv-suite-golden: $(DV_SUITE_GOLDEN)

test-suite: $(DV_SUITE_TEST_RESULTS)
	$(PYTHON) $(DV_DIR)/scripts/summary.py --known README.md $(DV_SUITE_TEST_RESULTS)

measure-suite: $(DV_SUITE_MEASURE_RESULTS) $(DV_SUITE_BOUND)
	$(PYTHON) $(DV_DIR)/scripts/summary.py --known README.md $(DV_MEASURE_PAIRS) \
	  --measure $(DV_OUT)/runs $(DV_SUITE_MEASURE_RESULTS)

# BRANCH BOUNDS FROM THE COMMIT LOGS
.PHONY: suite-bound

suite-bound: $(foreach k,$(DV_SUITE),$(DV_OUT)/prog/kernel_$(k).gold)
	@mkdir -p $(DV_OUT)/runs
	$(PYTHON) $(DV_DIR)/scripts/kernel_bound.py --table $(DV_SUITE_BOUND) \
	  $(foreach k,$(DV_SUITE),$(DV_OUT)/prog/kernel_$(k).elf)

# The measurement summary prints the model predictor's figures beside the measured ones.
$(DV_SUITE_BOUND): $(foreach k,$(DV_SUITE),$(DV_OUT)/prog/kernel_$(k).gold) \
  $(DV_DIR)/scripts/kernel_bound.py
	@mkdir -p $(@D)
	$(PYTHON) $(DV_DIR)/scripts/kernel_bound.py --table $@.tmp \
	  $(foreach k,$(DV_SUITE),$(DV_OUT)/prog/kernel_$(k).elf)
	mv $@.tmp $@
