#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

TARGET_HIT_CYCLES = 8
TARGET_TRACE_CYCLES = 5
TARGET_UOPS_PER_CYCLE = 4.5
TARGET_RATIO = 1.4

MEASURE = re.compile(r"^MEASURE (\S+) tc_disable=(\d) uops=(\d+) cycles=(\d+) upc=([\d.]+) "
                     r"hit_redirects=(\d+) hit_min=(\d+) hit_mean=([\d.]+) hit_max=(\d+) "
                     r"trace_redirects=(\d+) trace_mean=([\d.]+) trace_max=(\d+)$")


def read_known(path):
    """Known issues: the README's list, one line "- `name`: reason" each."""
    known = {}
    text = pathlib.Path(path).read_text()
    section = text.partition("\n## Known issues\n")[2].partition("\n## ")[0]
    if not section:
        sys.exit(f"summary: {path}: no 'Known issues' section")
    for line in section.splitlines():
        match = re.match(r"^- `([^`]+)`: (.*)$", line.strip())
        if match:
            known[match.group(1)] = match.group(2).strip()
        elif line.strip().startswith("- "):
            sys.exit(f"summary: {path}: unreadable known-issues line: {line!r}")
    return known


def judge(name, ok, known, counts):
    if ok:
        counts["passed"] += 1
        if name in known:
            print(f"PASS  {name} (listed as a known issue: {known[name]})")
        else:
            print(f"PASS  {name}")
    elif name in known:
        counts["known"] += 1
        print(f"KNOWN {name}: {known[name]}")
    else:
        counts["failed"] += 1
        print(f"FAIL  {name}")


def measurements(directory, known, counts):
    runs = {}
    for log in sorted(pathlib.Path(directory).glob("measure_*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = MEASURE.match(line)
            if match:
                runs[(match.group(1).removeprefix("measure_").removesuffix("_tcoff"),
                      int(match.group(2)))] = match
    kernels = sorted({kernel for kernel, _ in runs})
    if not kernels:
        print("FAIL  measurement: no MEASURE line found")
        counts["failed"] += 1
        return

    print()
    print(f"{'kernel':<20} {'uops/cycle':>10} {'TC off':>8} {'ratio':>6} {'I-cache hits':>13} "
          f"{'mean':>6} {'max':>4} {'trace hits':>11} {'mean':>6} {'max':>4}")
    worst_hit, worst_trace, trace_seen, worst_upc, worst_ratio = 0, 0, 0, None, None
    for kernel in kernels:
        on, off = runs.get((kernel, 0)), runs.get((kernel, 1))
        if on is None or off is None:
            print(f"FAIL  measurement of {kernel}: a mode is missing")
            counts["failed"] += 1
            continue
        upc_on, upc_off = float(on.group(5)), float(off.group(5))
        ratio = upc_on / upc_off if upc_off else 0.0
        print(f"{kernel:<20} {upc_on:>10.3f} {upc_off:>8.3f} {ratio:>6.2f} {on.group(6):>13} "
              f"{float(on.group(8)):>6.2f} {on.group(9):>4} {on.group(10):>11} "
              f"{float(on.group(11)):>6.2f} {on.group(12):>4}")
        if int(on.group(6)) == 0:
            print(f"FAIL  measurement of {kernel}: no redirect on an I-cache hit")
            counts["failed"] += 1
        worst_hit = max(worst_hit, int(on.group(9)))
        worst_trace = max(worst_trace, int(on.group(12)))
        trace_seen += int(on.group(10))
        worst_upc = upc_on if worst_upc is None else min(worst_upc, upc_on)
        worst_ratio = ratio if worst_ratio is None else min(worst_ratio, ratio)
    print()
    judge_target("target-icache-redirect", worst_hit <= TARGET_HIT_CYCLES,
                 f"max {worst_hit} <= {TARGET_HIT_CYCLES}", known, counts)
    judge_target("target-trace-hit", trace_seen > 0 and worst_trace <= TARGET_TRACE_CYCLES,
                 f"max {worst_trace} <= {TARGET_TRACE_CYCLES} over {trace_seen} redirects",
                 known, counts)
    judge_target("target-bandwidth", worst_upc is not None and worst_upc >= TARGET_UOPS_PER_CYCLE,
                 f"min {worst_upc:.3f} >= {TARGET_UOPS_PER_CYCLE}", known, counts)
    judge_target("target-ratio", worst_ratio is not None and worst_ratio >= TARGET_RATIO,
                 f"min {worst_ratio:.2f} >= {TARGET_RATIO}", known, counts)


def judge_target(name, ok, text, known, counts):
    if ok:
        counts["passed"] += 1
        print(f"PASS  {name} ({text})")
    elif name in known:
        counts["known"] += 1
        print(f"KNOWN {name} ({text}): {known[name]}")
    else:
        counts["failed"] += 1
        print(f"FAIL  {name} ({text})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--measure")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    known = read_known(args.known)
    counts = {"passed": 0, "failed": 0, "known": 0}
    for result in args.results:
        path = pathlib.Path(result)
        name = path.stem
        text = path.read_text().split() if path.exists() else []
        passed = text == [name, "PASS"]
        judge(name, passed, known, counts)
        if not passed and name not in known:
            log = path.with_suffix(".log")
            log_text = log.read_text(errors="replace") if log.exists() else ""
            # a planted fault counts as caught only when a check or the cycle watchdog fired
            if re.search(r"TEST FAILED|Assertion failed|watchdog|cycle budget", log_text):
                print(f"      TEST FAILED {name}: a check fired")
            else:
                print(f"      {name}: no check fired (build error, crash or time-out)")
    if args.measure:
        measurements(args.measure, known, counts)

    print(f"{counts['passed']} passed, {counts['failed']} failed")
    if counts["known"]:
        print(f"({counts['known']} failing on the known-issues list)")
    sys.exit(1 if counts["failed"] else 0)


if __name__ == "__main__":
    main()
