#!/usr/bin/env python3
"""Planted-fault (mutant) table: draw rows for a unit, and run rows against their tests.

The rows in mutants.tsv are deliberate test bugs. Each one is applied to a copy of rtl/
and never to the product.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
WAIVED = os.path.join(HERE, "waived.tsv")
TOTAL = 30
MAX_WAIVED = 2

# Planned size of every unit in lines of logic, and its files.
UNITS = {
    "npc": (700, ["lfe_npc.v"]),
    "btb": (900, ["lfe_btb.v"]),
    "tage": (1200, ["lfe_tage.v"]),
    "ras": (500, ["lfe_ras.v"]),
    "ftq": (900, ["lfe_ftq.v"]),
    "itlb": (700, ["lfe_itlb.v"]),
    "icache": (1500, ["lfe_icache.v", "lfe_icache_fill.v"]),
    "predecode": (1000, ["lfe_predecode.v", "lfe_rvc_expand.v"]),
    "decode": (900, ["lfe_decode.v", "lfe_decode_lane.v"]),
    "tcache": (1400, ["lfe_tcache.v"]),
    "tfill": (900, ["lfe_tfill.v"]),
    "uopq": (500, ["lfe_uopq.v", "lfe_fseq.v"]),
    "regs": (300, ["lfe_regs.v"]),
}

# Fault operators, tried in the drawn order until one applies to the line.
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-ge", r"(?<![<=])<(?![<=])", ">="),
    ("gt-le", r"(?<![->=])>(?![>=])", "<="),
    ("plus-minus", r"\+ 1\b", "- 1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("bitand-bitor", r"(?<!&)&(?!&)", "|"),
    ("drop-inv", r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|_ptr|state|flush|count|stall|busy|full|empty|hit|kill|stale"
)

CHECK_FIRED = re.compile(r"TEST FAILED|Assertion failed")

HEADER = ("# Deliberate test bugs: each row is applied to a copy of rtl/ and run against its test.\n"
          "# unit\tfile\tline\tclass\toperator\told\tnew\ttest\n")


def split_share():
    """Largest-remainder split of the total across units by planned size."""
    total_size = sum(size for size, _ in UNITS.values())
    exact = {unit: TOTAL * size / total_size for unit, (size, _) in UNITS.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    left = TOTAL - sum(share.values())
    for unit in sorted(exact, key=lambda u: exact[u] - share[u], reverse=True)[:left]:
        share[unit] += 1
    return share


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            for line in table:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 8:
                    sys.exit(f"mutants.tsv: malformed row: {line!r}")
                rows.append(fields)
    return rows


def read_known():
    """Rows listed in the README's known issues as `mutant-NN`, which do not fail the run."""
    known = {}
    with open(os.path.join(ROOT, "README.md")) as readme:
        for line in readme:
            match = re.match(r"^- `mutant-(\d+)`: (.*)$", line.strip())
            if match:
                known[int(match.group(1))] = match.group(2)
    return known


def read_waived():
    """Waived survivors: file, line, old text, reason."""
    waived = {}
    if os.path.exists(WAIVED):
        with open(WAIVED) as table:
            for line in table:
                if line.startswith("#") or not line.strip():
                    continue
                name, number, old, reason = line.rstrip("\n").split("\t")
                waived[(name, number, old)] = reason
    return waived


def logic_lines(path):
    """Candidate lines: code that an operator can change, outside comments and declarations."""
    with open(path) as source:
        lines = source.readlines()
    picks = []
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        stripped = code.strip()
        if not stripped or stripped.startswith(("`", "input", "output", "wire", "reg", "localparam",
                                               "parameter", "module", "endmodule", "genvar", "integer")):
            continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            picks.append((number, kind, text.rstrip("\n")))
    return picks


def shuf(items, count):
    if not items or count <= 0:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True,
                         text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def mutate(text, order):
    for name, pattern, replacement in order:
        code, sep, comment = text.partition("//")
        new_code, hits = re.subn(pattern, replacement, code, count=1)
        if hits:
            return name, new_code + sep + comment
    return None, None


def draw(unit, test):
    share = split_share()[unit]
    rows = read_table()
    if any(row[0] == unit for row in rows):
        sys.exit(f"{unit}: already drawn; later draws only add rows for other units")
    candidates = {"control": [], "data": []}
    for name in UNITS[unit][1]:
        for number, kind, text in logic_lines(os.path.join(ROOT, "rtl", name)):
            candidates[kind].append((name, number, kind, text))
    control_count = (share + 1) // 2
    picked = shuf(candidates["control"], control_count)
    picked += shuf(candidates["data"], share - len(picked))
    if len(picked) < share:
        picked += shuf([c for c in candidates["control"] if c not in picked], share - len(picked))
    new_rows = []
    for name, number, kind, text in picked:
        order = shuf(OPERATORS, len(OPERATORS))
        operator, new_text = mutate(text, order)
        new_rows.append([unit, name, str(number), kind, operator, text, new_text, test])
    with open(TABLE, "a") as table:
        if not rows and table.tell() == 0:
            table.write(HEADER)
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    print(f"{unit}: drew {len(new_rows)} of its share {share}")


def run_one(index, row, build):
    unit, name, number, _kind, _operator, old, new, test = row
    copy = os.path.join(build, f"m{index:02d}_{unit}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "rtl"))
    target = os.path.join(copy, "rtl", name)
    with open(target) as source:
        lines = source.readlines()
    line_no = int(number)
    if line_no > len(lines) or lines[line_no - 1].rstrip("\n") != old:
        # the line may have moved since the draw: take its nearest copy
        places = [i + 1 for i, text in enumerate(lines) if text.rstrip("\n") == old]
        if not places:
            return "LINE-GONE"
        line_no = min(places, key=lambda place: abs(place - line_no))
    lines[line_no - 1] = new + "\n"
    with open(target, "w") as source:
        source.writelines(lines)
    cmd = ["make", "--no-print-directory", "-C", ROOT, test, f"RTL_DIR={copy}/rtl",
           f"BUILD={copy}/build"]
    with open(os.path.join(copy, "test.log"), "w") as log:
        proc = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT)
    if proc.returncode == 0:
        return "SURVIVED"
    # a build error or a wall-clock time-out is no kill; a testbench check, a bound assertion
    # or the cycle watchdog is
    for folder, _dirs, files in os.walk(copy):
        for name in files:
            if name.endswith(".log") and name != "build.log":
                with open(os.path.join(folder, name), errors="replace") as log:
                    if CHECK_FIRED.search(log.read()):
                        return "killed"
    return "NO-KILL"


def run(units, build, jobs):
    rows = [(index, row) for index, row in enumerate(read_table()) if not units or row[0] in units]
    if not rows:
        sys.exit("no mutant rows to run")
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = list(pool.map(lambda item: run_one(item[0], item[1], build), rows))
    waived = read_waived()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"waived.tsv: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    known = read_known()
    failed = 0
    listed = 0
    for (index, row), verdict in zip(rows, verdicts):
        key = (row[1], row[2], row[5])
        if verdict == "SURVIVED" and key in waived:
            verdict = f"survived, waived: {waived[key]}"
        elif verdict != "killed" and index in known:
            verdict = f"{verdict}, on the known-issues list"
            listed += 1
        elif verdict != "killed":
            failed += 1
        print(f"mutant {index:02d} {row[0]:10s} {row[1]}:{row[2]} {row[7]} {verdict}")
    print(f"mutants: {len(rows) - failed - listed} passed, {failed} failed")
    if listed:
        print(f"({listed} surviving on the known-issues list)")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("unit", choices=sorted(UNITS))
    draw_cmd.add_argument("test")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_cmd.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_cmd.add_argument("units", nargs="*")
    sub.add_parser("shares")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.unit, args.test)
    elif args.cmd == "run":
        sys.exit(run(args.units, args.build, args.jobs))
    else:
        for unit, count in split_share().items():
            print(f"{unit}\t{count}")


if __name__ == "__main__":
    main()
