#!/usr/bin/env python3

import argparse
import random

# REGISTERS
WORK = ["s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5"]  # x8 to x15, every compressed form
COUNTERS = [["s2", "s3"], ["s4", "s5"], ["s6", "s7"], ["s8", "s9"]]  # two loop depths a level
DEPTH = "s10"  # recursion depth left
XORSHIFT = "s11"  # xorshift state behind every data-dependent choice

LEVELS = 4
LEVEL_COST = [0, 6000, 1200, 250]  # dynamic instructions a function of the level may take
RECURSION_MIN, RECURSION_SPAN = 20, 32  # depth 20 to 51, past the 32-entry return stack
REMAP_VA = 0x40000000
TARGET_INSTRUCTIONS = 60000

OPS_REG = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt", "sltu", "addw",
           "subw", "sllw", "mul", "mulw", "mulhu", "divu", "remu"]
OPS_IMM = ["addi", "xori", "ori", "andi", "slti", "addiw"]
OPS_SHIFT = ["slli", "srli", "srai"]
OPS_NARROW_PAIR = ["c.sub", "c.xor", "c.or", "c.and", "c.addw", "c.subw"]


class Program:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.seed = seed
        self.lines = []
        self.data = []
        self.rvc = False
        self.labels = 0
        self.narrow_share = self.rng.choice([0.3, 0.5, 0.7, 0.9])
        self.smc = self.rng.random() < 0.5
        self.paging = self.rng.random() < 0.5
        self.functions = [[] for _ in range(LEVELS)]
        self.cost = {}

    # OUTPUT
    def mode(self, rvc):
        if rvc != self.rvc:
            self.lines.append(f"  .option {'rvc' if rvc else 'norvc'}")
            self.rvc = rvc

    def wide(self, text):
        self.mode(False)
        self.lines.append(f"  {text}")

    def narrow(self, text):
        self.mode(True)
        self.lines.append(f"  {text}")

    def start(self, lines):
        self.lines = lines
        self.lines.append("  .option norvc")
        self.rvc = False

    def code(self, text):
        """32-bit code, one statement or label a line, with blank lines and comments kept."""
        lines = text.splitlines()[1:-1]
        for line in lines:
            line = line.strip()
            if not line:
                self.raw("")
            elif line.startswith("//"):
                self.raw(f"  {line}")
            elif line.endswith(":"):
                self.label(line[:-1])
            else:
                self.wide(line)

    def raw(self, text):
        self.lines.append(text)

    def label(self, name):
        self.lines.append(f"{name}:")

    def new_label(self, stem):
        self.labels += 1
        return f".L{stem}_{self.labels}"

    def table(self, name, entries):
        self.data.append("  .balign 8")
        self.data.append(f"{name}:")
        self.data.extend(f"  .dword {entry}" for entry in entries)

    # STRAIGHT-LINE CODE
    def alu_wide(self):
        r = self.rng
        rd, rs1, rs2 = r.choice(WORK), r.choice(WORK), r.choice(WORK)
        kind = r.randrange(10)
        if kind < 4:
            self.wide(f"{r.choice(OPS_REG)} {rd}, {rs1}, {rs2}")
        elif kind < 7:
            self.wide(f"{r.choice(OPS_IMM)} {rd}, {rs1}, {r.randint(-2048, 2047)}")
        elif kind == 7:
            self.wide(f"{r.choice(OPS_SHIFT)} {rd}, {rs1}, {r.randint(0, 63)}")
        elif kind == 8:
            offset = 8 * r.randrange(32)
            self.wide(f"{r.choice(['ld', 'sd'])} {rd}, {offset}(gp)")
        else:
            self.wide(f"fmv.d.x fa{r.randrange(4)}, {rs1}")
            self.wide(f"fadd.d fa4, fa4, fa{r.randrange(4)}")
            self.wide(f"fmv.x.d {rd}, fa4")
            return 3
        return 1

    def alu_narrow(self):
        r = self.rng
        rd, rs = r.choice(WORK), r.choice(WORK)
        kind = r.randrange(9)
        if kind == 0:
            self.narrow(f"c.addi {rd}, {r.choice([-32, -7, -1, 1, 3, 31])}")
        elif kind == 1:
            self.narrow(f"c.li {rd}, {r.randint(-32, 31)}")
        elif kind == 2:
            self.narrow(f"c.mv {rd}, {rs}")
        elif kind == 3:
            self.narrow(f"c.add {rd}, {rs}")
        elif kind == 4:
            self.narrow(f"c.slli {rd}, {r.randint(1, 63)}")
        elif kind == 5:
            self.narrow(f"{r.choice(['c.srli', 'c.srai'])} {rd}, {r.randint(1, 63)}")
        elif kind == 6:
            self.narrow(f"c.andi {rd}, {r.randint(-32, 31)}")
        elif kind == 7:
            self.narrow(f"{r.choice(OPS_NARROW_PAIR)} {rd}, {rs}")
        else:
            self.narrow(f"c.addiw {rd}, {r.randint(-32, 31)}")
        return 1

    def straight(self, count):
        cost = 0
        for _ in range(count):
            if self.rng.random() < self.narrow_share:
                cost += self.alu_narrow()
            else:
                cost += self.alu_wide()
        return cost

    def sized(self, size):
        # Only single ALU instructions here, because the caller needs the exact byte count.
        while size > 0:
            if size == 2 or (size % 4 and self.rng.random() < 0.5) or self.rng.random() < 0.4:
                self.alu_narrow()
                size -= 2
            else:
                r = self.rng
                self.wide(f"{r.choice(OPS_IMM)} {r.choice(WORK)}, {r.choice(WORK)}, "
                          f"{r.randint(-2048, 2047)}")
                size -= 4
        return 31

    def xorshift_step(self):
        for shift, op in ((13, "slli"), (7, "srli"), (17, "slli")):
            self.wide(f"{op} t0, {XORSHIFT}, {shift}")
            self.wide(f"xor {XORSHIFT}, {XORSHIFT}, t0")
        return 6

    # CONDITIONS
    def branch_if(self, target, counter=None, short=False):
        """Branch to target on a data-dependent condition."""
        r = self.rng
        kind = r.randrange(4 if counter else 3)
        if kind == 0 or (kind == 1 and not short):
            register = "a5" if short else "t0"
            self.wide(f"srli {register}, {XORSHIFT}, {r.randrange(40)}")
            self.wide(f"andi {register}, {register}, {r.choice([1, 1, 3, 7, 15])}")
            if short:
                self.narrow(f"{r.choice(['c.beqz', 'c.bnez'])} {register}, {target}")
            else:
                self.wide(f"{r.choice(['beqz', 'bnez'])} {register}, {target}")
            return 3
        if kind == 1:
            self.wide(f"andi a5, {r.choice(WORK)}, {r.choice([1, 2, 4, 6])}")
            self.narrow(f"{r.choice(['c.beqz', 'c.bnez'])} a5, {target}")
            return 2
        if kind == 2:
            op = r.choice(["beq", "bne", "blt", "bge", "bltu", "bgeu"])
            self.wide(f"{op} {r.choice(WORK)}, {r.choice(WORK)}, {target}")
            return 1
        self.wide(f"andi t0, {counter}, {r.choice([1, 3, 7])}")
        self.wide(f"{r.choice(['beqz', 'bnez'])} t0, {target}")
        return 2

    # ITEMS OF A FUNCTION BODY
    def items(self, level, depth, budget, count, counter=None):
        cost = 0
        for _ in range(count):
            cost += self.item(level, depth, budget - cost, counter)
        return cost

    def item(self, level, depth, budget, counter):
        r = self.rng
        callees = [f for deeper in self.functions[level + 1:] for f in deeper]
        callees = [f for f in callees if self.cost[f] + 10 < budget]
        choices = ["straight"] * 4 + ["xorshift"] + ["straddle"]
        if budget > 30:
            choices += ["branch"] * 4
        if depth < 2 and budget > 200:
            choices += ["loop"] * 2 + ["hot"]
        if callees:
            choices += ["call"] * 3 + ["icall"] * 2
        if budget > 100:
            choices += ["switch"] * 2
        if level < 2 and budget > (RECURSION_MIN + RECURSION_SPAN) * self.cost["rec_fn"] + 10:
            choices += ["recurse"]
        kind = r.choice(choices)

        if kind == "straight":
            return self.straight(r.choice([1, 1, 2, 3, 5, 8, 13]))
        if kind == "xorshift":
            return self.xorshift_step()
        if kind == "straddle":
            # Known sizes fill the line up to byte 62, so the next 32-bit instruction straddles.
            self.mode(True)
            self.raw("  .balign 64")
            cost = 32 + self.sized(62)
            return cost + self.alu_wide()
        if kind == "branch":
            return self.if_else(level, depth, budget, counter)
        if kind == "loop":
            return self.loop(level, depth, budget)
        if kind == "hot":
            return self.hot_loop(level, depth, budget)
        if kind == "call":
            callee = r.choice(callees)
            self.wide(f"jal ra, {callee}")
            return self.cost[callee] + 1
        if kind == "icall":
            return self.indirect_call(callees)
        if kind == "switch":
            return self.switch(level, depth, budget, counter)
        return self.recurse()

    def recurse(self):
        self.wide(f"srli {DEPTH}, {XORSHIFT}, {self.rng.randrange(40)}")
        self.wide(f"andi {DEPTH}, {DEPTH}, {RECURSION_SPAN - 1}")
        self.wide(f"addi {DEPTH}, {DEPTH}, {RECURSION_MIN}")
        self.wide("jal ra, rec_fn")
        return 4 + (RECURSION_MIN + RECURSION_SPAN) * self.cost["rec_fn"]

    def if_else(self, level, depth, budget, counter):
        r = self.rng
        skip, end = self.new_label("else"), self.new_label("end")
        short = r.random() < 0.4
        cost = self.branch_if(skip, counter, short)
        if short:
            cost += self.straight(r.randint(1, 8))
        else:
            cost += self.items(level, depth, budget // 2, r.randint(1, 2), counter)
        if r.random() < 0.5:
            self.label(skip)
            return cost
        if short:
            self.narrow(f"c.j {end}")
        else:
            self.wide(f"j {end}")
        self.label(skip)
        cost += 1 + self.straight(r.randint(1, 6))
        self.label(end)
        return cost

    def loop(self, level, depth, budget):
        r = self.rng
        counter = COUNTERS[level][depth]
        top = self.new_label("loop")
        trips = 8
        self.wide(f"srli {counter}, {XORSHIFT}, {r.randrange(40)}")
        self.wide(f"andi {counter}, {counter}, {trips - 1}")
        self.wide(f"addi {counter}, {counter}, 1")
        self.label(top)
        body = self.items(level, depth + 1, budget // trips - 8, r.randint(1, 4), counter)
        if r.random() < 0.5:
            body += self.xorshift_step()
        if r.random() < 0.5:
            self.narrow(f"c.addi {counter}, -1")
        else:
            self.wide(f"addi {counter}, {counter}, -1")
        self.wide(f"bnez {counter}, {top}")
        return 3 + trips * (body + 2)

    def hot_loop(self, level, depth, budget):
        r = self.rng
        counter = COUNTERS[level][depth]
        top, skip = self.new_label("hot"), self.new_label("skip")
        leaves = [f for f in self.functions[LEVELS - 1] if level < LEVELS - 1]
        self.wide(f"li {counter}, 1")
        slot = len(self.lines) - 1
        self.label(top)
        body = self.straight(r.randint(2, 9))
        if r.random() < 0.6:
            body += self.branch_if(skip, counter) + self.straight(r.randint(1, 3))
            self.label(skip)
        if leaves and r.random() < 0.6:
            leaf = r.choice(leaves)
            self.wide(f"jal ra, {leaf}")
            body += 1 + self.cost[leaf]
        body += self.straight(r.randint(0, 4))
        self.wide(f"addi {counter}, {counter}, -1")
        self.wide(f"bnez {counter}, {top}")
        trips = max(1, min(r.randint(12, 48), (budget - 1) // (body + 2)))
        self.lines[slot] = f"  li {counter}, {trips}"
        return 1 + trips * (body + 2)

    def index_into(self, table, size):
        self.wide(f"srli t1, {XORSHIFT}, {self.rng.randrange(40)}")
        self.wide(f"andi t1, t1, {size - 1}")
        self.wide("slli t1, t1, 3")
        self.wide(f"la t2, {table}")
        self.wide("add t2, t2, t1")
        self.wide("ld t1, 0(t2)")

    def indirect_call(self, callees):
        r = self.rng
        table = self.new_label("calls")
        entries = [r.choice(callees) for _ in range(4)]
        self.table(table, entries)
        self.index_into(table, 4)
        if r.random() < 0.5:
            self.narrow("c.jalr t1")
        else:
            self.wide("jalr ra, t1")
        return 8 + max(self.cost[e] for e in entries)

    def switch(self, level, depth, budget, counter):
        r = self.rng
        size = r.choice([2, 4, 4, 8])
        table = self.new_label("cases")
        end = self.new_label("join")
        cases = [f"{table}_{i}" for i in range(size)]
        self.table(table, [r.choice(cases) for _ in range(size)])
        self.index_into(table, size)
        # Through t0 the jump is a return by the hint rules, as some compilers emit it.
        if r.random() < 0.15:
            self.wide("mv t0, t1")
            self.wide("jr t0")
        else:
            self.wide("jr t1")
        worst = 0
        for index, case in enumerate(cases):
            self.label(case)
            if r.random() < 0.3:
                worst = max(worst, self.items(level, depth, budget // 4, 1, counter))
            else:
                worst = max(worst, self.straight(r.randint(1, 5)))
            if index == size - 1 and r.random() < 0.5:
                continue
            if r.random() < 0.5:
                self.narrow(f"c.j {end}")
            else:
                self.wide(f"j {end}")
        self.label(end)
        return 8 + worst + 1

    # FUNCTIONS
    def prologue(self):
        if self.rng.random() < 0.5:
            self.narrow("c.addi16sp sp, -16")
            self.narrow("c.sdsp ra, 8(sp)")
        else:
            self.wide("addi sp, sp, -16")
            self.wide("sd ra, 8(sp)")

    def epilogue(self):
        if self.rng.random() < 0.5:
            self.narrow("c.ldsp ra, 8(sp)")
            self.narrow("c.addi16sp sp, 16")
        else:
            self.wide("ld ra, 8(sp)")
            self.wide("addi sp, sp, 16")
        self.ret()

    def ret(self):
        kind = self.rng.randrange(3)
        if kind == 0:
            self.narrow("c.jr ra")
        elif kind == 1:
            self.wide("ret")
        else:
            self.wide("jalr zero, 0(ra)")

    def function(self, name, level):
        r = self.rng
        self.raw("")
        self.mode(True)
        if r.random() < 0.15:
            # The entry sits 62 bytes before a page end, so its first 32-bit instruction
            # after the prefix straddles two 4 KB pages.
            self.raw("  .balign 4096")
            self.raw(f"  .skip {4096 - 64}")
            self.label(name)
            self.sized(62)
            self.alu_wide()
        else:
            self.raw(f"  .balign {r.choice([2, 4, 8, 32, 64])}")
            self.label(name)
        leaf = level == LEVELS - 1
        if not leaf:
            self.prologue()
        cost = 4 + 33 + self.items(level, 0, LEVEL_COST[level], r.randint(2, 6))
        if leaf:
            self.ret()
        else:
            self.epilogue()
        self.cost[name] = cost

    def recursive_function(self):
        self.raw("")
        self.label("rec_fn")
        self.prologue()
        self.wide(f"beqz {DEPTH}, .Lrec_base")
        self.wide(f"addi {DEPTH}, {DEPTH}, -1")
        cost = 8 + self.straight(self.rng.randint(1, 6))
        self.wide("jal ra, rec_fn")
        cost += self.straight(self.rng.randint(0, 4))
        self.label(".Lrec_base")
        self.epilogue()
        self.cost["rec_fn"] = cost

    def leaf_body(self, name):
        """A leaf with no absolute address in it, so that it runs at any virtual address."""
        r = self.rng
        self.label(name)
        self.wide(f"li a0, {r.randint(-2048, 2047)}")
        cost = 1
        for _ in range(r.randint(2, 5)):
            if r.random() < 0.5:
                skip = self.new_label("skip")
                cost += self.branch_if(skip) + self.straight(r.randint(1, 4))
                self.label(skip)
            else:
                cost += self.straight(r.randint(1, 6))
        self.ret()
        return cost + 1

    # SELF-MODIFYING CODE
    def smc_function(self):
        self.raw("")
        self.mode(True)
        self.raw("  .balign 64")
        self.code("""
            smc_fn:
            addi a0, zero, 0
            smc_imm:
            addi a0, a0, 1
            smc_branch:
            beq a0, a0, .Lsmc_taken
            addi a0, a0, 7
            .Lsmc_taken:
            smc_narrow:
        """)
        self.narrow("c.addi a0, 1")
        self.sized(62 - 18)
        self.label("smc_straddle")
        self.wide("addi a0, a0, 3")
        self.label("smc_skip")
        self.narrow("c.nop")
        self.narrow("c.addi a0, 2")
        self.label("smc_exit")
        self.narrow("c.jr ra")
        self.narrow("c.addi a0, 5")
        self.ret()
        self.cost["smc_fn"] = 34

    def smc_patch(self):
        r = self.rng
        warm = r.randint(2, 6)
        # beq and bne differ in funct3 bit 12, c.addi a0, 1 and 3 in immediate bit 1, the upper
        # half of the straddling addi steps its immediate by 0x10, c.nop and c.j .+4 differ by
        # 0xa010, and c.jr ra and c.nop by 0x8083.
        self.code(f"""
            li t3, {warm}
            .Lsmc_warm:
            jal ra, smc_fn
            addi t3, t3, -1
            bnez t3, .Lsmc_warm

            la t3, smc_imm
            lw t4, 0(t3)
            li t5, 1 << 20
            add t4, t4, t5
            sw t4, 0(t3)
            la t3, smc_branch
            lw t4, 0(t3)
            li t5, 1 << 12
            xor t4, t4, t5
            sw t4, 0(t3)
            la t3, smc_narrow
            lhu t4, 0(t3)
            xori t4, t4, 0x8
            sh t4, 0(t3)
            la t3, smc_straddle
            lhu t4, 2(t3)
            addi t4, t4, 0x10
            sh t4, 2(t3)
            la t3, smc_skip
            lhu t4, 0(t3)
            li t5, 0xa010
            xor t4, t4, t5
            sh t4, 0(t3)
            la t3, smc_exit
            lhu t4, 0(t3)
            li t5, 0x8083
            xor t4, t4, t5
            sh t4, 0(t3)
            fence.i
            jal ra, smc_fn
            add {r.choice(WORK)}, {r.choice(WORK)}, a0
        """)
        return 40 + (warm + 1) * 35

    # PAGING
    def paging_setup(self):
        asid = self.rng.randint(1, 255)
        self.code(f"""

            // 4 KB identity pages over the first 2 MB, a 2 MB page above them
            PMP_OPEN
            la t0, l0_text
            li t1, (0x80000000 >> 12 << 10) | PTE_ALL
            li t2, 512
            li t3, 1 << 10
            .Lmap_text:
            sd t1, 0(t0)
            addi t0, t0, 8
            add t1, t1, t3
            addi t2, t2, -1
            bnez t2, .Lmap_text
            PTE_SET l1_text, 0, l0_text, PTE_PTR
            PTE_SET_ABS l1_text, 1, 0x80200000, PTE_ALL
            PTE_SET root, 2, l1_text, PTE_PTR

            // one code page at REMAP_VA, switched between two physical copies
            PTE_SET root, 1, l1_remap, PTE_PTR
            PTE_SET l1_remap, 0, l0_remap, PTE_PTR
            PTE_SET l0_remap, 0, remap_a, PTE_CODE
            la t0, remap_a
            la t1, remap_b
            xor t0, t0, t1
            srli t0, t0, 2
            la t1, remap_flip
            sd t0, 0(t1)

            la t0, root
            srli t0, t0, 12
            li t1, SATP_SV39 | ({asid} << 44)
            or t0, t0, t1
            csrw satp, t0
            sfence.vma
            li t0, MSTATUS_MPP_MASK
            csrc mstatus, t0
            li t0, MSTATUS_MPP_S
            csrs mstatus, t0
            la t0, s_main
            csrw mepc, t0
            mret
            s_main:
        """)
        return asid

    def remap_block(self, asid):
        r = self.rng
        self.code(f"""
            li t3, {REMAP_VA:#x}
            jalr ra, t3
            add {r.choice(WORK)}, {r.choice(WORK)}, a0
            la t3, l0_remap
            ld t4, 0(t3)
            la t5, remap_flip
            ld t5, 0(t5)
            xor t4, t4, t5
            sd t4, 0(t3)
            li t3, {REMAP_VA:#x}
            li t4, {asid}
            srli t0, {XORSHIFT}, {r.randrange(40)}
            andi t0, t0, 3
            beqz t0, .Lsfence_all
            addi t0, t0, -1
            beqz t0, .Lsfence_addr
            addi t0, t0, -1
            beqz t0, .Lsfence_asid
            sfence.vma t3, t4
            j .Lsfence_done
            .Lsfence_all:
            sfence.vma
            j .Lsfence_done
            .Lsfence_addr:
            sfence.vma t3, zero
            j .Lsfence_done
            .Lsfence_asid:
            sfence.vma zero, t4
            .Lsfence_done:
            li t3, {REMAP_VA:#x}
            jalr ra, t3
        """)
        return 40 + 2 * self.cost["remap"]

    # WHOLE PROGRAM
    def build(self):
        r = self.rng
        body = []

        # Callees come first so that every caller knows their cost.
        self.start(body)
        self.recursive_function()
        if self.smc:
            self.smc_function()
        for level in range(LEVELS - 1, 0, -1):
            for index in range(r.randint(2, 5)):
                name = f"fn{level}_{index}"
                self.function(name, level)
                self.functions[level].append(name)
        functions = body

        remap = []
        if self.paging:
            self.start(remap)
            self.mode(True)
            for copy in ("remap_a", "remap_b"):
                self.raw("  .balign 4096")
                self.cost["remap"] = max(self.cost.get("remap", 0), self.leaf_body(copy))

        self.start([])
        self.lines.insert(0, '#include "common.h"')
        self.lines.insert(1, "")
        self.raw(f"  // seed {self.seed}, compressed share {self.narrow_share}, "
                 f"self-modifying code {'on' if self.smc else 'off'}, "
                 f"paging {'on' if self.paging else 'off'}")
        self.raw("  TEST_START fail_trap")
        self.wide("la sp, stack_top")
        self.wide("la gp, scratch")
        self.wide(f"li {XORSHIFT}, {r.getrandbits(63) | 1:#x}")
        asid = self.paging_setup() if self.paging else 0

        self.raw("")
        outer = self.new_label("outer")
        self.wide(f"li {COUNTERS[0][0]}, 1")
        slot = len(self.lines) - 1
        self.label(outer)
        cost = self.items(0, 1, TARGET_INSTRUCTIONS // 4, r.randint(2, 5))
        cost += self.recurse()
        cost += self.items(0, 1, TARGET_INSTRUCTIONS // 4, r.randint(2, 5))
        if self.smc:
            cost += self.smc_patch()
        if self.paging:
            cost += self.remap_block(asid)
        self.wide(f"addi {COUNTERS[0][0]}, {COUNTERS[0][0]}, -1")
        self.wide(f"bnez {COUNTERS[0][0]}, {outer}")
        repeat = max(2, min(12, TARGET_INSTRUCTIONS // max(cost, 1)))
        self.lines[slot] = f"  li {COUNTERS[0][0]}, {repeat}"
        self.raw("")
        self.raw("  TEST_EXIT 0")

        # TEXT
        self.lines.extend(functions)
        self.lines.extend(remap)
        self.raw("")
        self.mode(True)
        self.raw("  .balign 4")
        self.label("fail_trap")
        self.raw("  TEST_EXIT 2")

        # DATA
        self.raw("")
        self.raw("  .data")
        self.lines.extend(self.data)
        self.raw("  .balign 8")
        self.label("scratch")
        self.raw("  .space 256")
        if self.paging:
            self.raw("  .balign 4096")
            for table in ("root", "l1_text", "l0_text", "l1_remap", "l0_remap"):
                self.label(table)
                self.raw("  .space 4096")
            self.label("remap_flip")
            self.raw("  .dword 0")
        self.raw("  .balign 16")
        self.raw("  .space 4096")
        self.label("stack_top")
        self.raw("")
        self.raw("  TOHOST_SECTION")
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write a random RV64GC test program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    text = Program(args.seed).build()
    with open(args.output, "w") as out:
        out.write(text)


if __name__ == "__main__":
    main()
