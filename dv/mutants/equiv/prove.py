#!/usr/bin/env python3
import argparse
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
MUTANTS = os.path.join(os.path.dirname(HERE), "mutants.tsv")
PROOFS = os.path.join(HERE, "proofs.tsv")


def read_rows(path, width):
    rows = []
    with open(path) as table:
        for line in table:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != width:
                sys.exit(f"{path}: malformed row: {line!r}")
            rows.append(fields)
    return rows


def new_text(name, old):
    """The planted text of the mutants.tsv row with this file and old text."""
    found = [row[6] for row in read_rows(MUTANTS, 8) if row[1] == name and row[5] == old]
    if len(found) != 1:
        raise RuntimeError(f"{len(found)} rows of mutants.tsv plant {old.strip()!r} in {name}")
    return found[0]


def prepare(work, rtl, name, old, new):
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        os.makedirs(os.path.join(work, side))
        for source in glob.glob(os.path.join(rtl, "*.v")) + glob.glob(os.path.join(rtl, "*.vh")):
            shutil.copy(source, os.path.join(work, side))
    target = os.path.join(work, "gate", name)
    with open(target) as source:
        lines = source.read().split("\n")
    places = [index for index, text in enumerate(lines) if text == old]
    if len(places) != 1:
        raise RuntimeError(f"{name} holds {old.strip()!r} {len(places)} times, not once")
    lines[places[0]] = new
    with open(target, "w") as source:
        source.write("\n".join(lines))


def prove(config, work, limit):
    stem = os.path.splitext(config)[0]
    shutil.copy(os.path.join(HERE, config), work)
    with open(os.path.join(work, "sby.log"), "w") as log:
        proc = subprocess.Popen(["sby", "-f", config], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # the solvers run as children of sby, so the whole group is stopped
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            return "UNDECIDED (time limit)"
    status = os.path.join(work, stem, "status")
    if not os.path.exists(status):
        return "ERROR (no status)"
    with open(status) as result:
        words = result.read().split()
    word = words[0] if words else "ERROR"
    return word if word in ("PASS", "FAIL") else f"UNDECIDED ({word})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=600, help="seconds for each proof")
    args = parser.parse_args()

    proved = 0
    failed = 0
    for config, name, old in read_rows(PROOFS, 3):
        work = os.path.join(args.build, os.path.splitext(config)[0])
        start = time.monotonic()
        try:
            prepare(work, args.rtl, name, old, new_text(name, old))
            verdict = prove(config, work, args.timeout)
        except (RuntimeError, OSError) as error:
            verdict = f"ERROR ({error})"
        if verdict == "PASS":
            proved += 1
        else:
            failed += 1
        print(f"equiv {config:24s} {name:20s} {verdict} in {time.monotonic() - start:.0f} s")
    print(f"mutants-equiv: {proved} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
