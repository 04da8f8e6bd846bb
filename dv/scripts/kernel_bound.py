#!/usr/bin/env python3

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import golden  # noqa: E402

# MEASUREMENT CONDITIONS AND TARGETS
RESOLVE_CYCLES = 10
TRACE_REDIRECT_CYCLES = 5
MISS_CYCLES = 20
TARGET_UOPS_PER_CYCLE = 4.5

# LINE AND BLOCK RULES
LINE_UOPS = 8
LINE_TRANSFERS = 3
LINE_SOURCE_LINES = 3
CACHE_LINE_BYTES = 64

# PREDICTOR MODEL
CONDITIONAL_HISTORIES = (0, 4, 8, 16, 32, 64, 128, 256)
INDIRECT_HISTORIES = (0, 4, 8, 16, 32, 64)
HASH_BASE = 0x100000001B3
MASK64 = (1 << 64) - 1

NONE, CONDITIONAL, JUMP, CALL, INDIRECT, RETURN = range(6)


def is_link(register):
    return register in (1, 5)


def transfer_kind(instr):
    if instr & 3 == 3:
        opcode = instr & 0x7F
        rd = (instr >> 7) & 31
        rs1 = (instr >> 15) & 31
        if opcode == 0x63:
            return CONDITIONAL
        if opcode == 0x6F:
            return CALL if is_link(rd) else JUMP
        if opcode == 0x67:
            return RETURN if is_link(rs1) and not is_link(rd) else INDIRECT
        return NONE

    quadrant = instr & 3
    funct3 = (instr >> 13) & 7
    if quadrant == 1:
        if funct3 == 5:
            return JUMP
        if funct3 in (6, 7):
            return CONDITIONAL
    elif quadrant == 2 and funct3 == 4 and (instr >> 2) & 31 == 0 and (instr >> 7) & 31:
        rs1 = (instr >> 7) & 31
        if (instr >> 12) & 1:
            return INDIRECT
        return RETURN if is_link(rs1) else INDIRECT
    return NONE


class History:
    """Rolling hashes of the newest events, one per length."""

    def __init__(self, lengths):
        self.lengths = lengths
        self.events = []
        self.hashes = [0] * len(lengths)
        self.drop = [pow(HASH_BASE, length, 1 << 64) for length in lengths]

    def push(self, event):
        self.events.append(event)
        count = len(self.events)
        for index, length in enumerate(self.lengths):
            if not length:
                continue
            value = (self.hashes[index] * HASH_BASE + event) & MASK64
            if count > length:
                value = (value - self.events[count - 1 - length] * self.drop[index]) & MASK64
            self.hashes[index] = value


class Conditional:
    """Tagged tables without capacity limit or aliasing, longest match first."""

    def __init__(self):
        self.tables = [{} for _ in CONDITIONAL_HISTORIES]

    def predict_and_train(self, pc, hashes, taken):
        keys = [(pc, value) for value in hashes]
        hits = [index for index in range(len(keys)) if keys[index] in self.tables[index]]
        prediction = False
        provider = alternate = None
        if hits:
            provider = hits[-1]
            alternate = hits[-2] if len(hits) > 1 else None
            counter = self.tables[provider][keys[provider]]
            prediction = counter >= 0
            if counter in (-1, 0) and alternate is not None:
                prediction = self.tables[alternate][keys[alternate]] >= 0

        # train the provider, and the alternate while the provider is weak
        for index in (provider, alternate):
            if index is None:
                continue
            counter = self.tables[index][keys[index]]
            self.tables[index][keys[index]] = min(counter + 1, 3) if taken else max(counter - 1, -4)
            if index == provider and counter not in (-1, 0):
                break

        if prediction != taken:
            first = 0 if provider is None else provider + 1
            for index in range(first, len(keys)):
                self.tables[index].setdefault(keys[index], 0 if taken else -1)
        return prediction == taken


class Indirect:
    """Last target per branch and path, the longest confident path first."""

    def __init__(self):
        self.tables = [{} for _ in INDIRECT_HISTORIES]

    def predict_and_train(self, pc, hashes, target):
        keys = [(pc, value) for value in hashes]
        entries = [self.tables[index].get(keys[index]) for index in range(len(keys))]
        prediction = None
        for entry in reversed(entries):
            if entry and entry[1]:
                prediction = entry[0]
                break
        if prediction is None:
            for entry in reversed(entries):
                if entry:
                    prediction = entry[0]
                    break

        for index, key in enumerate(keys):
            entry = entries[index]
            self.tables[index][key] = (target, entry is not None and entry[0] == target)
        return prediction == target


def analyse(records):
    conditional_history = History(CONDITIONAL_HISTORIES)
    indirect_history = History(INDIRECT_HISTORIES)
    conditional = Conditional()
    indirect = Indirect()
    counts = dict(instructions=0, conditionals=0, indirects=0, returns=0, lines=0,
                  conditional_misses=0, indirect_misses=0)
    code_lines = set()
    code_pages = set()

    line_uops = line_transfers = 0
    line_sources = set()

    for index, record in enumerate(records):
        pc, instr, length = record[0], record[1], record[2]
        if record[5] or record[6]:
            continue
        next_pc = records[index + 1][0] if index + 1 < len(records) else pc + length
        taken = next_pc != pc + length
        kind = transfer_kind(instr)
        counts["instructions"] += 1
        sources = {pc // CACHE_LINE_BYTES, (pc + length - 1) // CACHE_LINE_BYTES}
        code_lines |= sources
        code_pages.add(pc >> 12)

        # trace lines
        if line_uops and len(line_sources | sources) > LINE_SOURCE_LINES:
            counts["lines"] += 1
            line_uops = line_transfers = 0
            line_sources = set()
        line_uops += 1
        line_sources |= sources
        line_transfers += kind != NONE
        if (line_uops == LINE_UOPS or line_transfers == LINE_TRANSFERS
                or kind in (INDIRECT, RETURN)):
            counts["lines"] += 1
            line_uops = line_transfers = 0
            line_sources = set()

        # predictors
        if kind == CONDITIONAL:
            counts["conditionals"] += 1
            if not conditional.predict_and_train(pc, conditional_history.hashes, taken):
                counts["conditional_misses"] += 1
            event = (pc << 1) | taken
        elif kind == INDIRECT:
            counts["indirects"] += 1
            if not indirect.predict_and_train(pc, indirect_history.hashes, next_pc):
                counts["indirect_misses"] += 1
            event = next_pc
        elif kind == RETURN:
            counts["returns"] += 1
            event = next_pc
        elif taken:
            event = next_pc
        else:
            continue
        conditional_history.push(event)
        indirect_history.push(event)

    counts["lines"] += line_uops > 0
    counts["code_lines"] = len(code_lines)
    counts["code_pages"] = len(code_pages)
    return counts


def budget(counts, translated):
    per_mille = 1000.0 / counts["instructions"]
    rate = counts["instructions"] / counts["lines"]
    conditional_m = counts["conditional_misses"] * per_mille
    indirect_m = counts["indirect_misses"] * per_mille
    misses = conditional_m + indirect_m
    walks = counts["code_pages"] if translated else 0
    cold = MISS_CYCLES * (counts["code_lines"] + walks) * per_mille

    cycles = 1000.0 / rate + (RESOLVE_CYCLES + TRACE_REDIRECT_CYCLES) * misses + cold
    return dict(
        conditionals=counts["conditionals"] * per_mille,
        indirects=counts["indirects"] * per_mille,
        rate=rate, conditional_m=conditional_m, indirect_m=indirect_m, cold=cold,
        cycles=cycles, upc=1000.0 / cycles)


def main():
    parser = argparse.ArgumentParser(
        description="What a kernel's own branches allow the front end, from its Spike commit "
                    "log (NAME.spike.log beside NAME.elf).")
    parser.add_argument("--translated", action="store_true",
                        help="count a walk for every code page touched")
    parser.add_argument("--table", help="also write the figures here, one kernel a line")
    parser.add_argument("elf", nargs="+")
    args = parser.parse_args()

    rows = []
    print(f"{'kernel':<10} {'instr':>8} {'cond/k':>7} {'ind/k':>6} {'r':>5} {'m_cond':>7} "
          f"{'m_ind':>6} {'c':>6} {'T':>7} {'upc':>6}  risk")
    for path in args.elf:
        elf = pathlib.Path(path)
        name = elf.stem.removeprefix("kernel_")
        try:
            entry, _, symbols = golden.read_elf(str(elf))
            records = golden.parse_log(str(elf.with_suffix(".spike.log")), entry,
                                       symbols["tohost"])
        except (golden.GoldenError, OSError, KeyError) as error:
            sys.exit(f"kernel_bound: {elf}: {error}")
        counts = analyse(records)
        figures = budget(counts, args.translated)
        risk = "upc" if figures["upc"] < TARGET_UOPS_PER_CYCLE else "-"
        print(f"{name:<10} {counts['instructions']:>8} {figures['conditionals']:>7.1f} "
              f"{figures['indirects']:>6.1f} {figures['rate']:>5.2f} "
              f"{figures['conditional_m']:>7.2f} {figures['indirect_m']:>6.2f} "
              f"{figures['cold']:>6.2f} {figures['cycles']:>7.1f} {figures['upc']:>6.2f}  {risk}")
        rows.append(f"{name} instructions={counts['instructions']} "
                    f"m_cond={figures['conditional_m']:.3f} m_ind={figures['indirect_m']:.3f} "
                    f"upc={figures['upc']:.3f}")

    if args.table:
        pathlib.Path(args.table).write_text("".join(row + "\n" for row in rows))


if __name__ == "__main__":
    main()
