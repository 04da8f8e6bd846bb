#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

TARGET_HIT_CYCLES = 8
TARGET_TRACE_CYCLES = 5
TARGET_UOPS_PER_CYCLE = 4.5
TARGET_RATIO = 1.4
# lookup conflicts, data-array conflicts and training yields, % of the cycles of any kernel
LIMIT_CONFLICT_PCT = 3.0

FEATURES = ["loops", "switch", "recursion", "callloop", "rvc"]
CAUSES = ["backend", "miss", "decode", "mismatch", "override", "refusal", "p1b", "lookup",
          "yield", "data", "partial", "ftq", "tshort", "wshort", "switch", "wgap", "wait"]
MODES = ["on", "tcoff", "pairoff"]
SUFFIX = {"on": "", "tcoff": "_tcoff", "pairoff": "_pairoff"}
KINDS = ["cond", "indirect", "return", "other"]

MEASURE = re.compile(r"^MEASURE (\S+) tc_disable=(\d) pair_disable=(\d) uops=(\d+) cycles=(\d+) "
                     r"upc=([\d.]+) hit_redirects=(\d+) hit_min=(\d+) hit_mean=([\d.]+) "
                     r"hit_max=(\d+) trace_redirects=(\d+) trace_mean=([\d.]+) trace_max=(\d+)$")
FIELDS = ["name", "tc_disable", "pair_disable", "uops", "cycles", "upc", "hit_redirects",
          "hit_min", "hit_mean", "hit_max", "trace_redirects", "trace_mean", "trace_max"]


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


def run_entries(known, build_tag):
    """Known-issue names of top-level runs, which carry no hyphen, unlike targets and unit runs."""
    names = set()
    for name in known:
        if build_tag and name.startswith(f"{build_tag}-"):
            name = name[len(build_tag) + 1:]
        if "-" not in name and not name.startswith("cov_"):
            names.add(name)
    return names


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


def read_account(line):
    fields = line.split()
    run = {"name": fields[1]}
    for field in fields[2:]:
        key, _, value = field.partition("=")
        run[key] = [int(v) for v in value.split(",")] if "," in value else int(value)
    # the rename column leads the cause list and must stay empty under the measurement conditions
    run["rename"], run["causes"] = run["causes"][0], dict(zip(CAUSES, run["causes"][1:]))
    run["mispredicts"] = dict(zip(KINDS, run["mispredicts"]))
    return run


def run_key(name):
    """(kernel, mode) of a measure run."""
    kernel = name.removeprefix("measure_")
    for mode in ("tcoff", "pairoff"):
        if kernel.endswith(SUFFIX[mode]):
            return kernel.removesuffix(SUFFIX[mode]), mode
    return kernel, "on"


def read_measure(match):
    run = dict(zip(FIELDS, match.groups()))
    for key in FIELDS[1:]:
        run[key] = float(run[key]) if "." in run[key] else int(run[key])
    return run


def read_runs(directory, results):
    runs, accounts = {}, {}
    for result in results:
        name = pathlib.Path(result).stem
        if not name.startswith("measure_"):
            continue
        log = pathlib.Path(directory) / f"{name}.log"
        if not log.exists():
            continue
        key = run_key(name)
        for line in log.read_text(errors="replace").splitlines():
            match = MEASURE.match(line)
            if match:
                runs[key] = read_measure(match)
            elif line.startswith("ACCOUNT "):
                accounts[key] = read_account(line)
    return runs, accounts


def read_bound(directory):
    """Model predictor figures of make suite-bound, one kernel a line."""
    path = pathlib.Path(directory) / "suite_bound.txt"
    if not path.exists():
        return None
    bound = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        bound[fields[0]] = {key: float(value) for key, _, value in
                            (field.partition("=") for field in fields[1:])}
    return bound


def percent(part, whole):
    return f"{100.0 * part / whole:.1f}" if whole else "-"


def ratio_text(part, whole, digits=2):
    return f"{part / whole:.{digits}f}" if whole else "-"


def bandwidth_table(title, kernels, runs, totals, modes):
    print()
    print(title)
    print(f"{'kernel':<20} {'uops/cycle':>10} {'TC off':>8} {'ratio':>6} {'>=4.5':>6} {'>=1.4':>6} "
          f"{'pairs off':>9} {'I-cache hits':>13} {'mean':>6} {'max':>4} {'trace hits':>11} "
          f"{'mean':>6} {'max':>4}")
    sums = {mode: [0, 0] for mode in modes}
    for kernel in kernels:
        on, off = runs[(kernel, "on")], runs[(kernel, "tcoff")]
        single = f"{runs[(kernel, 'pairoff')]['upc']:>9.3f}" if "pairoff" in modes else f"{'-':>9}"
        ratio = on["upc"] / off["upc"] if off["upc"] else 0.0
        print(f"{kernel:<20} {on['upc']:>10.3f} {off['upc']:>8.3f} {ratio:>6.2f} "
              f"{'yes' if on['upc'] >= TARGET_UOPS_PER_CYCLE else 'no':>6} "
              f"{'yes' if ratio >= TARGET_RATIO else 'no':>6} {single} "
              f"{on['hit_redirects']:>13} {on['hit_mean']:>6.2f} {on['hit_max']:>4} "
              f"{on['trace_redirects']:>11} {on['trace_mean']:>6.2f} {on['trace_max']:>4}")
        for mode in modes:
            sums[mode][0] += runs[(kernel, mode)]["uops"]
            sums[mode][1] += runs[(kernel, mode)]["cycles"]
    if totals:
        upc = {mode: sums[mode][0] / sums[mode][1] if sums[mode][1] else 0.0 for mode in modes}
        single = f"{upc['pairoff']:>9.3f}" if "pairoff" in modes else f"{'-':>9}"
        print(f"{'total':<20} {upc['on']:>10.3f} {upc['tcoff']:>8.3f} "
              f"{ratio_text(upc['on'], upc['tcoff']):>6} {'':>6} {'':>6} {single}")


def accounting_tables(kernels, accounts):
    names = [(k, mode) for k in kernels for mode in MODES if (k, mode) in accounts]
    label = {key: key[0] + SUFFIX[key[1]] for key in names}

    print()
    print("Cycles by cause at the rename interface, % of cycles")
    print(f"{'run':<26} {'cycles':>8} {'8 uops':>7} " + " ".join(f"{c:>8}" for c in CAUSES))
    for key in names:
        run = accounts[key]
        print(f"{label[key]:<26} {run['cycles']:>8} {percent(run['histogram'][8], run['cycles']):>7} "
              + " ".join(f"{percent(run['causes'][c], run['cycles']):>8}" for c in CAUSES))

    print()
    print("Correct-path micro-ops per cycle, % of cycles")
    print(f"{'run':<26} " + " ".join(f"{n:>5}" for n in range(9)))
    for key in names:
        run = accounts[key]
        print(f"{label[key]:<26} "
              + " ".join(f"{percent(v, run['cycles']):>5}" for v in run["histogram"]))

    print()
    print("Mispredictions per 1,000 micro-ops, micro-ops per block, trace hits, training drops")
    print(f"{'run':<26} " + " ".join(f"{k:>8}" for k in KINDS)
          + f" {'trace':>6} {'window':>6} {'hit %':>6} {'part %':>6} {'updates':>8} "
          f"{'BTB':>5} {'TAGE':>5}")
    for key in names:
        run = accounts[key]
        mpki = " ".join(f"{1000.0 * run['mispredicts'][k] / run['uops']:>8.2f}"
                        if run["uops"] else f"{'-':>8}" for k in KINDS)
        window_blocks = run["blocks"] - run["trace_blocks"]
        print(f"{label[key]:<26} {mpki} "
              f"{ratio_text(run['trace_uops'], run['trace_blocks'], 1):>6} "
              f"{ratio_text(run['window_uops'], window_blocks, 1):>6} "
              f"{percent(run['trace_blocks'], run['blocks']):>6} "
              f"{percent(run['partials'], run['trace_blocks']):>6} {run['trains']:>8} "
              f"{run['btb_drops']:>5} {run['tage_drops']:>5}")


def conflict_table(kernels, accounts):
    """Cycles with a held lookup or trace read, with pairs on, against the specification's limit."""
    print()
    print(f"Pairs and conflicts with pairs on, % of cycles (limit {LIMIT_CONFLICT_PCT:.0f} % for "
          f"lookup, yield and data together)")
    print(f"{'kernel':<20} {'pairs':>8} {'P1B ovr':>8} {'lookup':>7} {'yield':>7} {'data':>7} "
          f"{'total':>7} {'lost':>7} {'<=3 %':>6}")
    worst = 0.0
    for kernel in kernels:
        run = accounts[(kernel, "on")]
        share = 100.0 * run["conflict_cycles"] / run["cycles"] if run["cycles"] else 0.0
        lost = sum(run["causes"][c] for c in ("lookup", "yield", "data"))
        worst = max(worst, share)
        print(f"{kernel:<20} {run['pairs']:>8} {run['p1b_overrides']:>8} "
              f"{percent(run['lk_conflicts'], run['cycles']):>7} "
              f"{percent(run['train_yields'], run['cycles']):>7} "
              f"{percent(run['rd_conflicts'], run['cycles']):>7} {share:>7.2f} "
              f"{percent(lost, run['cycles']):>7} "
              f"{'yes' if share <= LIMIT_CONFLICT_PCT else 'no':>6}")
    return worst


def model_table(kernels, runs, accounts, bound):
    print()
    print("Mispredictions per 1,000 micro-ops by kind, against the model predictor of make "
          "suite-bound")
    print(f"{'kernel':<20} {'cond':>8} {'model':>6} {'indirect':>8} {'model':>6} {'return':>8} "
          f"{'other':>8} {'bound':>6} {'ratio <=':>8}")
    for kernel in kernels:
        run, model = accounts[(kernel, "on")], bound[kernel]
        rates = {k: 1000.0 * run["mispredicts"][k] / run["uops"] if run["uops"] else 0.0
                 for k in KINDS}
        upc_off = runs[(kernel, "tcoff")]["upc"]
        ceiling = ratio_text(model["upc"], upc_off)
        print(f"{kernel:<20} {rates['cond']:>8.2f} {model['m_cond']:>6.2f} "
              f"{rates['indirect']:>8.2f} {model['m_ind']:>6.2f} {rates['return']:>8.2f} "
              f"{rates['other']:>8.2f} {model['upc']:>6.2f} {ceiling:>8}")


def measurements(directory, results, features, known, counts, pairs):
    modes = MODES if pairs else [mode for mode in MODES if mode != "pairoff"]
    runs, accounts = read_runs(directory, results)
    kernels = sorted({kernel for kernel, _ in runs} | {kernel for kernel, _ in accounts})
    if not kernels:
        print("FAIL  measurement: no MEASURE line found")
        counts["failed"] += 1
        return
    complete = []
    for kernel in kernels:
        missing = [mode for mode in modes
                   if (kernel, mode) not in runs or (kernel, mode) not in accounts]
        if missing:
            print(f"FAIL  measurement of {kernel}: no {' or '.join(missing)} run, "
                  f"or its accounting is missing")
            counts["failed"] += 1
        else:
            complete.append(kernel)
    suite = [k for k in complete if k not in features]
    programs = [k for k in complete if k in features]

    if suite:
        bandwidth_table("Kernel suite", suite, runs, True, modes)
        accounting_tables(suite, accounts)
        if pairs:
            conflict_table(suite, accounts)
        bound = read_bound(directory)
        unbounded = [k for k in suite if bound is None or k not in bound]
        if unbounded:
            print(f"FAIL  measurement: no model figures for {' '.join(unbounded)} "
                  f"(suite_bound.txt of make suite-bound)")
            counts["failed"] += 1
        else:
            model_table(suite, runs, accounts, bound)
    if programs:
        bandwidth_table("Feature programs", programs, runs, False, modes)
        accounting_tables(programs, accounts)
        if pairs:
            conflict_table(programs, accounts)

    worst_hit, worst_trace, trace_seen = 0, 0, 0
    for kernel in complete:
        on = runs[(kernel, "on")]
        if on["hit_redirects"] == 0:
            print(f"FAIL  measurement of {kernel}: no redirect on an I-cache hit")
            counts["failed"] += 1
        worst_hit = max(worst_hit, on["hit_max"])
        worst_trace = max(worst_trace, on["trace_max"])
        trace_seen += on["trace_redirects"]
    for key, run in accounts.items():
        if run["rename"] != 0:
            print(f"FAIL  measurement of {run['name']}: {run['rename']} cycles with rename not ready")
            counts["failed"] += 1

    # The bandwidth targets are judged on the suite once it exists.
    judged = suite or programs
    worst_upc = min((runs[(k, "on")]["upc"] for k in judged), default=None)
    worst_ratio = min((runs[(k, "on")]["upc"] / runs[(k, "tcoff")]["upc"]
                       if runs[(k, "tcoff")]["upc"] else 0.0 for k in judged), default=None)
    # The conflict limit holds for every kernel and program, and it is measured only where the
    # pair observation points are built in.
    shares = [100.0 * accounts[(k, "on")]["conflict_cycles"] / accounts[(k, "on")]["cycles"]
              if accounts[(k, "on")]["cycles"] else 0.0 for k in complete]
    unobserved = [k for k in complete if not pairs or not accounts[(k, "on")].get("pair_obs")]
    print()
    judge_target("target-icache-redirect", worst_hit <= TARGET_HIT_CYCLES,
                 f"max {worst_hit} <= {TARGET_HIT_CYCLES}", known, counts)
    judge_target("target-trace-hit", trace_seen > 0 and worst_trace <= TARGET_TRACE_CYCLES,
                 f"max {worst_trace} <= {TARGET_TRACE_CYCLES} over {trace_seen} redirects",
                 known, counts)
    judge_target("target-bandwidth", worst_upc is not None and worst_upc >= TARGET_UOPS_PER_CYCLE,
                 f"min {worst_upc or 0.0:.3f} >= {TARGET_UOPS_PER_CYCLE}", known, counts)
    judge_target("target-ratio", worst_ratio is not None and worst_ratio >= TARGET_RATIO,
                 f"min {worst_ratio or 0.0:.2f} >= {TARGET_RATIO}", known, counts)
    if unobserved:
        judge_target("limit-conflicts", False, "not measured, the pair observation points are "
                     f"not built in for {' '.join(unobserved)}", known, counts)
    else:
        over = [f"{k} {share:.2f} %" for k, share in zip(complete, shares)
                if share > LIMIT_CONFLICT_PCT]
        text = f"max {max(shares, default=0.0):.2f} % <= {LIMIT_CONFLICT_PCT:.0f} %"
        if over:
            text += f", over on {', '.join(over)}"
        judge_target("limit-conflicts", bool(shares) and not over, text, known, counts)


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
    parser.add_argument("--measure", help="folder of the measurement logs")
    parser.add_argument("--features", default=" ".join(FEATURES),
                        help="feature programs, tabled apart from the suite")
    parser.add_argument("--build-tag", help="a known issue named TAG-<run> also applies")
    parser.add_argument("--defined", help="every top-level run of the makefiles, space-separated")
    parser.add_argument("--pairs", action="store_true",
                        help="the design has pairs: require the pairs-off runs, judge the conflicts")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    known = read_known(args.known)
    if args.build_tag:
        prefix = f"{args.build_tag}-"
        known.update({name[len(prefix):]: reason for name, reason in known.items()
                      if name.startswith(prefix)})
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
        measurements(args.measure, args.results, args.features.split(), known, counts, args.pairs)

    # A listed run that no target runs is reported, because a renamed or misspelt entry would
    # otherwise pass unseen. Without the full list every listed run outside this target is.
    ran = {pathlib.Path(result).stem for result in args.results}
    listed = run_entries(known, args.build_tag) - ran
    if args.defined is not None:
        for name in sorted(listed - set(args.defined.split())):
            print(f"NOTE  {name} is listed as a known issue but is no run of the makefiles")
    else:
        for name in sorted(listed):
            print(f"NOTE  {name} is listed as a known issue but is not a run of this target")

    print(f"{counts['passed']} passed, {counts['failed']} failed")
    if counts["known"]:
        print(f"({counts['known']} failing on the known-issues list)")
    sys.exit(1 if counts["failed"] else 0)


if __name__ == "__main__":
    main()
