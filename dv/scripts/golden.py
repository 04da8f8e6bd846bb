#!/usr/bin/env python3
"""Turn a Spike commit log into the testbench's expected stream, and an ELF into its memory image.

Stream lines, hex without 0x unless noted:
  I pc instr len(dec) priv(dec) satp trap(dec) exc(dec) exc_upper(dec) rs1_value rs2_value
  S addr data bytes(dec)      store of the I line above it, virtual address
"""

import argparse
import re
import struct
import sys

EXC_NONE, EXC_ACCESS, EXC_PAGE = 0, 1, 2
FETCH_FAULTS = {
    "trap_instruction_access_fault": EXC_ACCESS,
    "trap_instruction_page_fault": EXC_PAGE,
}
MRET, SRET = 0x30200073, 0x10200073

COMMIT = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
DISASM = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
TRAP = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)$")
TVAL = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)$")
IGNORED = re.compile(r"^core\s+\d+: >>>>")


class GoldenError(Exception):
    pass


def read_elf(path):
    data = open(path, "rb").read()
    if data[:4] != b"\x7fELF" or data[4] != 2:
        raise GoldenError(f"{path}: not an ELF64 file")
    entry, phoff, shoff = struct.unpack_from("<QQQ", data, 24)
    phentsize, phnum, shentsize, shnum = struct.unpack_from("<HHHH", data, 54)

    segments = []
    for index in range(phnum):
        ptype, _, offset, _, paddr, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + index * phentsize)
        if ptype == 1 and memsz:
            body = data[offset:offset + filesz] + bytes(memsz - filesz)
            segments.append((paddr, body))

    symbols = {}
    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + index * shentsize)
                for index in range(shnum)]
    for section in sections:
        if section[1] != 2:
            continue
        strtab = sections[section[6]]
        for offset in range(section[4], section[4] + section[5], 24):
            name_offset, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", data, offset)
            start = strtab[4] + name_offset
            name = data[start:data.index(b"\0", start)].decode()
            symbols[name] = value
    return entry, segments, symbols


def write_image(segments, path):
    words = {}
    for base, body in segments:
        for offset, byte in enumerate(body):
            address = base + offset
            word = words.setdefault(address & ~7, bytearray(8))
            word[address & 7] = byte
    with open(path, "w") as out:
        for address in sorted(words):
            out.write(f"{address:x} {int.from_bytes(words[address], 'little'):016x}\n")


def parse_log(path, entry, tohost):
    records = []
    regs = [0] * 32
    priv, mpp, spp, satp = 3, 0, 0, 0
    started = False
    last_disasm = None
    pending_fault = None

    def flush_fault(tval):
        pc, exc, fault_priv = pending_fault
        upper = 0
        if tval is not None and tval != pc:
            if tval != pc + 2:
                raise GoldenError(f"fetch fault at {pc:x} with tval {tval:x}")
            upper = 1
        records.append([pc, 0, 0, fault_priv, satp, 0, exc, upper, 0, 0, []])

    for number, line in enumerate(open(path, errors="replace"), 1):
        line = line.rstrip("\n")
        if pending_fault and not TVAL.match(line):
            flush_fault(None)
            pending_fault = None

        commit = COMMIT.match(line)
        if commit:
            line_priv = int(commit.group(1))
            pc = int(commit.group(2), 16)
            instr = int(commit.group(3), 16)
            started = started or pc == entry
            if started and line_priv != priv:
                raise GoldenError(f"line {number}: privilege {line_priv}, expected {priv}")

            length = 4 if instr & 3 == 3 else 2
            rs1 = regs[(instr >> 15) & 31]
            rs2 = regs[(instr >> 20) & 31]
            record = [pc, instr, length, priv, satp, 0, EXC_NONE, 0, rs1, rs2, []]
            if instr == MRET:
                priv, mpp = mpp, 0
            elif instr == SRET:
                priv, spp = spp, 0

            tokens = commit.group(4).split()
            index = 0
            while index < len(tokens):
                name = tokens[index]
                if name == "mem":
                    address = int(tokens[index + 1], 16)
                    index += 2
                    if index < len(tokens) and tokens[index].startswith("0x"):
                        text = tokens[index][2:]
                        record[10].append((address, int(text, 16), len(text) // 2))
                        index += 1
                    continue
                value = int(tokens[index + 1], 16)
                index += 2
                if re.fullmatch(r"x\d+", name):
                    number_reg = int(name[1:])
                    if number_reg:
                        regs[number_reg] = value
                elif name == "c384_satp":
                    satp = value
                elif name == "c768_mstatus":
                    mpp, spp = (value >> 11) & 3, (value >> 8) & 1
                elif name == "c256_sstatus":
                    spp = (value >> 8) & 1
                elif not re.fullmatch(r"(f\d+|c\d+_\w+)", name):
                    raise GoldenError(f"line {number}: unknown write {name}")
            if started:
                records.append(record)
                if any(store[0] == tohost for store in record[10]):
                    return records
            continue

        disasm = DISASM.match(line)
        if disasm:
            last_disasm = (int(disasm.group(1), 16), int(disasm.group(2), 16))
            continue

        trap = TRAP.match(line)
        if trap:
            name, epc = trap.group(1), int(trap.group(2), 16)
            if name.startswith("interrupt"):
                raise GoldenError(f"line {number}: unexpected {name}")
            if started:
                if name in FETCH_FAULTS:
                    pending_fault = (epc, FETCH_FAULTS[name], priv)
                else:
                    if last_disasm is None or last_disasm[0] != epc:
                        raise GoldenError(f"line {number}: no encoding for the trap at {epc:x}")
                    instr = last_disasm[1]
                    if instr & 3 != 3:
                        instr &= 0xFFFF
                    length = 4 if instr & 3 == 3 else 2
                    records.append([epc, instr, length, priv, satp, 1, EXC_NONE, 0,
                                    regs[(instr >> 15) & 31], regs[(instr >> 20) & 31], []])
            mpp, priv = priv, 3
            continue

        tval = TVAL.match(line)
        if tval:
            if pending_fault:
                flush_fault(int(tval.group(1), 16))
                pending_fault = None
            continue

        if IGNORED.match(line) or not line.strip():
            continue
        raise GoldenError(f"line {number}: cannot parse: {line}")

    raise GoldenError("the log ends before the tohost store")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--stream", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()

    try:
        entry, segments, symbols = read_elf(args.elf)
        if "tohost" not in symbols:
            raise GoldenError("no tohost symbol")
        records = parse_log(args.log, entry, symbols["tohost"])
    except (GoldenError, OSError, struct.error, ValueError, IndexError) as error:
        sys.exit(f"golden: {error}")

    write_image(segments, args.image)
    with open(args.stream, "w") as out:
        for pc, instr, length, priv, satp, trap, exc, upper, rs1, rs2, stores in records:
            out.write(f"I {pc:x} {instr:x} {length} {priv} {satp:x} {trap} {exc} {upper} "
                      f"{rs1:x} {rs2:x}\n")
            for address, data, size in stores:
                out.write(f"S {address:x} {data:x} {size}\n")
    print(f"golden: {len(records)} instructions")


if __name__ == "__main__":
    main()
