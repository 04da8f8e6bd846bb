# Register header check: sw/lfe_regs.h is compiled against the register map of the RTL and the
# register table of the specification.

BUILD ?= build
RTL_DIR ?= rtl
CC ?= cc

REGS_OUT := $(BUILD)/regs
REGS_HEADER := sw/lfe_regs.h
REGS_SPEC := doc/interface.rst

.PHONY: test-regs

# Every offset becomes an assertion on the header's macro of the same name, and so do the
# CTRL bits and the hart ID width.
$(REGS_OUT)/lfe_regs_map.c: $(RTL_DIR)/lfe_defs.vh $(REGS_SPEC)
	@mkdir -p $(@D)
	sed -n \
	  -e "s/^\`define \(LFE_REG_[A-Z0-9_]*\) *[0-9]*'h\([0-9a-fA-F]*\).*/_Static_assert(\1 == 0x\2u, \"\1 in the RTL\");/p" \
	  -e "s/^\`define LFE_CTRL_TC_DISABLE *\([0-9]*\).*/_Static_assert(LFE_CTRL_TC_DISABLE_BIT == \1u, \"LFE_CTRL_TC_DISABLE_BIT\");/p" \
	  -e "s/^\`define LFE_CTRL_PAIR_DISABLE *\([0-9]*\).*/_Static_assert(LFE_CTRL_PAIR_DISABLE_BIT == \1u, \"LFE_CTRL_PAIR_DISABLE_BIT\");/p" \
	  -e "s/^\`define LFE_HART_ID_W *\([0-9]*\).*/_Static_assert(LFE_HART_ID_MASK == (1ull << \1) - 1u, \"LFE_HART_ID_MASK\");/p" \
	  $(RTL_DIR)/lfe_defs.vh > $@.tmp
	awk '/^   \* - 0x[0-9A-Fa-f]+$$/ { offset = $$3; getline; \
	  if (match($$0, /``[A-Z0-9_]+``/)) { name = substr($$0, RSTART + 2, RLENGTH - 4); \
	  printf "_Static_assert(LFE_REG_%s == %su, \"LFE_REG_%s in the specification\");\n", \
	  name, offset, name } }' $(REGS_SPEC) >> $@.tmp
	mv $@.tmp $@

# The header must also hold no offset that the RTL or the specification lacks.
test-regs: $(REGS_OUT)/lfe_regs_map.c $(REGS_HEADER)
	$(CC) -std=c11 -Wall -Wextra -Werror -pedantic -fsyntax-only -include $(REGS_HEADER) \
	  $(REGS_OUT)/lfe_regs_map.c
	@rtl=$$(grep -c "^_Static_assert(LFE_REG_.* in the RTL" $(REGS_OUT)/lfe_regs_map.c); \
	spec=$$(grep -c "^_Static_assert(LFE_REG_.* in the specification" $(REGS_OUT)/lfe_regs_map.c); \
	header=$$(grep -c "^#define LFE_REG_" $(REGS_HEADER)); \
	if [ "$$rtl" -ne "$$header" ] || [ "$$spec" -ne "$$header" ] || [ "$$header" -eq 0 ]; then \
	  echo "regs: $$header offsets in $(REGS_HEADER), $$rtl in the RTL, $$spec in the specification"; \
	  exit 1; \
	fi; \
	echo "regs: $$header offsets, the CTRL bits and the hart ID width match"
