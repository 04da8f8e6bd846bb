# Larawag-IFU build, lint and test entry points.

SHELL := /bin/bash
BUILD ?= build
RTL_DIR ?= rtl
RTL_F := $(RTL_DIR)/lfe.f
SIM_F := $(RTL_DIR)/lfe_macros_sim.f
CHK_F := $(RTL_DIR)/chk/lfe_chk.f
TOP   := lfe_top

VERILATOR ?= verilator
SLANG     ?= slang
VL_JOBS   ?= 4

.PHONY: all ci lint lint-verilator lint-slang test elab model mutants measure coverage clean

all: lint test elab

ci: lint test elab mutants formal coverage

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -I$(RTL_DIR) --top-module $(TOP) \
	  $(RTL_DIR)/lint_waivers.vlt -F $(RTL_F) -F $(SIM_F)

lint-slang:
	$(SLANG) -q --top $(TOP) -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F)
	$(SLANG) -q --top $(TOP) -I$(RTL_DIR) -F $(RTL_F) -F $(SIM_F) -F $(CHK_F)

# TESTS
test: test-units test-regs test-top test-rand test-sim2

test-units: test-ftq test-npc test-ras test-icache test-predecode test-bpu test-tcache

# PLANTED FAULTS (deliberate test bugs, each run on a copy of rtl/)
MUTANT_UNITS ?=

# The script's makes take their slots from this make's job server, which the + hands on.
mutants:
	+python3 dv/mutants/mutants.py run --build $(abspath $(BUILD))/mutants $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

include dv/dv.mk
include dv/suite.mk
include dv/ftq/ftq.mk
include dv/npc/npc.mk
include dv/ras/ras.mk
include dv/icache/icache.mk
include dv/predecode/predecode.mk
include dv/bpu/bpu.mk
include dv/tcache/tcache.mk
include dv/regs/regs.mk
include dv/coverage/coverage.mk
include dv/mutants/equiv.mk
include formal/formal.mk
include model/model.mk
include tools/tools.mk
include tools/pnr.mk
include tools/eqcheck.mk
include tools/gate.mk
