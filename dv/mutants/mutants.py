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
import threading

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
WAIVED = os.path.join(HERE, "waived.tsv")
PROVED = os.path.join(HERE, "equiv", "proofs.tsv")
TOTAL = 30
MAX_WAIVED = 2

# Planned size of every unit in lines of logic, and its files.
UNITS = {
    "npc": (700, ["lfe_npc.v", "lfe_npc_p0.v", "lfe_npc_p1.v", "lfe_npc_learn.v", "lfe_npc_ring.v",
                  "lfe_npc_acts.v", "lfe_npc_ftq.v", "lfe_npc_trn.v", "lfe_hist.v", "lfe_ubtb.v"]),
    "btb": (900, ["lfe_btb.v", "lfe_btb_update.v", "lfe_itt.v", "lfe_bank_arb.v"]),
    "tage": (1200, ["lfe_tage.v", "lfe_tage_hash.v", "lfe_tage_train.v"]),
    "ras": (500, ["lfe_ras.v", "lfe_ras_find.v", "lfe_ras_acts.v", "lfe_ras_apply.v"]),
    "ftq": (900, ["lfe_ftq.v"]),
    "itlb": (700, ["lfe_itlb.v"]),
    "icache": (1500, ["lfe_icache.v", "lfe_icache_fill.v", "lfe_pfetch.v"]),
    "predecode": (1000, ["lfe_predecode.v", "lfe_rvc_expand.v"]),
    "decode": (900, ["lfe_decode.v", "lfe_decode_lane.v"]),
    "tcache": (1400, ["lfe_tcache.v", "lfe_tcache_lookup.v", "lfe_tcache_select.v",
                      "lfe_tcache_write.v", "lfe_tcache_read.v",
                      "lfe_tcache_probe.v"]),
    "tfill": (900, ["lfe_tfill.v", "lfe_tfill_lane.v", "lfe_tfill_queue.v"]),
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

# A testbench check, a bound assertion or a cycle watchdog. The top-level testbench prints
# "ERROR n @cycle" for each failed check and for its watchdog, and stops with a bare $fatal.
CHECK_FIRED = re.compile(r"TEST FAILED|Assertion failed|^ERROR\b", re.MULTILINE)

# An elaboration check, whose fault can only stop the build.
ELAB_TASK = re.compile(r"^\s*\$(error|fatal|warning|info)\b")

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


def read_proved():
    """Survivors proved equivalent to the design by `make mutants-equiv`: file, old text, proof."""
    proved = {}
    if os.path.exists(PROVED):
        with open(PROVED) as table:
            for line in table:
                if line.startswith("#") or not line.strip():
                    continue
                config, name, old = line.rstrip("\n").split("\t")
                proved[(name, old)] = config
    return proved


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
        if number < len(lines) and ELAB_TASK.match(lines[number]):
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


def changed_lines(name, since):
    """Line numbers of rtl/name that differ from the git revision since."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", f"rtl/{name}"],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def draw(unit, test, extra=0, lines="", since=None):
    """Draw a unit's share, or only the rows it lacks after a row left the table. With extra,
    draw that many rows beyond what the unit holds, for a unit whose logic has changed. With
    lines (file:first-last), draw only from that range of one of the unit's files, and with
    since, only from the lines changed since that git revision."""
    share = split_share()[unit]
    rows = read_table()
    held = [row for row in rows if row[0] == unit]
    wanted = extra if extra else share - len(held)
    if extra:
        share = len(held) + extra
    if wanted <= 0:
        sys.exit(f"{unit}: its share of {share} is drawn; later draws only add rows")
    taken = {(row[1], row[5]) for row in held}
    only_file, first, last = None, 0, 0
    if lines:
        only_file, span = lines.split(":")
        first, last = (int(n) for n in span.split("-"))
        if only_file not in UNITS[unit][1]:
            sys.exit(f"{unit}: {only_file} is not one of its files")
    candidates = {"control": [], "data": []}
    for name in UNITS[unit][1]:
        if only_file and name != only_file:
            continue
        changed = changed_lines(name, since) if since else None
        for number, kind, text in logic_lines(os.path.join(ROOT, "rtl", name)):
            if only_file and not first <= number <= last:
                continue
            if changed is not None and number not in changed:
                continue
            if (name, text) not in taken:
                candidates[kind].append((name, number, kind, text))
    held_control = sum(1 for row in held if row[3] == "control")
    control_count = min(wanted, max(0, (share + 1) // 2 - held_control))
    picked = shuf(candidates["control"], control_count)
    picked += shuf(candidates["data"], wanted - len(picked))
    if len(picked) < wanted:
        picked += shuf([c for c in candidates["control"] if c not in picked], wanted - len(picked))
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
    print(f"{unit}: drew {len(new_rows)}, {len(held) + len(new_rows)} of its share {share}")


def find_line(tree, unit, name, number, old):
    """The file and line of a row's text in tree/rtl: the drawn line, else its nearest copy in
    the drawn file, else its only copy in another file of the unit (a file that was split)."""
    def places(file_name):
        with open(os.path.join(tree, "rtl", file_name)) as source:
            return [i + 1 for i, text in enumerate(source.read().split("\n")) if text == old]

    here = places(name) if os.path.exists(os.path.join(tree, "rtl", name)) else []
    if here:
        return name, min(here, key=lambda place: abs(place - int(number)))
    elsewhere = [(other, place) for other in UNITS[unit][1] if other != name
                 and os.path.exists(os.path.join(tree, "rtl", other)) for place in places(other)]
    if len(elsewhere) == 1:
        return elsewhere[0]
    return None, None


class Slots:
    """Job slots of make's job server. Under make the script takes the recipe's own slot and
    a token for every further make it starts, and alone it serves its own slots from a fifo."""

    def __init__(self, build, jobs):
        self.env = dict(os.environ)
        self.lock = threading.Lock()
        self.spare = True
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        if fifo and os.path.exists(fifo.group(1)):
            self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR)
            return
        if pipe and all(self.open_fd(int(fd)) for fd in pipe.groups()):
            self.read_fd, self.write_fd = (int(fd) for fd in pipe.groups())
            return
        path = os.path.join(build, "jobserver")
        if os.path.exists(path):
            os.remove(path)
        os.mkfifo(path)
        self.read_fd = self.write_fd = os.open(path, os.O_RDWR)
        os.write(self.write_fd, b"+" * (jobs - 1))
        self.env["MAKEFLAGS"] = f" -j{jobs} --jobserver-auth=fifo:{path}"

    @staticmethod
    def open_fd(fd):
        try:
            os.fstat(fd)
            return True
        except OSError:
            return False

    def take(self):
        with self.lock:
            if self.spare:
                self.spare = False
                return None
        return os.read(self.read_fd, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.spare = True
        else:
            os.write(self.write_fd, token)


def make(slots, copy, tree, target, extra=(), log_name="test.log"):
    """One make in a job slot, with its output appended to the copy's log."""
    cmd = ["make", "--no-print-directory", "-C", tree, target, f"RTL_DIR={copy}/rtl",
           f"BUILD={copy}/build", *extra]
    token = slots.take()
    try:
        with open(os.path.join(copy, log_name), "a") as log:
            proc = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, env=slots.env,
                                  pass_fds=() if slots.read_fd == slots.write_fd
                                  else (slots.read_fd, slots.write_fd))
    finally:
        slots.give(token)
    return proc.returncode


# RUN LISTS
# A list target names its runs through make print-<target>-runs. Its runs are made a few at a
# time, by name, through the subset target and variable of its kind.
LIST_KINDS = {
    "top": {"subset": "dv-only", "variable": "DV_ONLY", "extra": [], "batch": None,
            "log": "top/runs/{run}.log", "result": "top/runs/{run}.result",
            "pass": r" PASS$"},
    # The predictor list runs in xargs, outside the job server, so it goes one run per make.
    "bpu": {"subset": "test-bpu", "variable": "BPU_RUNS", "extra": ["BPU_JOBS=1"], "batch": 1,
            "log": "bpu/{test}.{seed}.log", "result": "bpu/{test}.{seed}.log.result",
            "pass": r"^pass$"},
}

# Early runs are the ones most likely to kill: each program once, the directed runs, the other
# seeds, then the variants of all of them, and the long suite and measurement runs last.
VARIANT = re.compile(r"_(tctoggle|tcoff|pairoff|pairtoggle|nopairs)(:|$)")


def run_rank(name):
    if name.startswith("measure_"):
        return 5
    if name.startswith("suite_"):
        return 4
    if VARIANT.search(name):
        return 3
    seed = re.search(r"_s(\d+)$", name)
    if seed:
        return 0 if seed.group(1) == "1" else 2
    return 1


def list_runs(tree, test):
    """The kind and ordered runs of a list target, or None for a target that is not a list."""
    proc = subprocess.run(["make", "-s", "--no-print-directory", "-C", tree, f"print-{test}-runs"],
                          capture_output=True, text=True, env={
                              k: v for k, v in os.environ.items() if k != "MAKEFLAGS"})
    if proc.returncode != 0:
        return None
    runs = proc.stdout.split()
    if not runs:
        sys.exit(f"{test}: the list has no runs")
    kind = "bpu" if test.startswith("test-bpu") else "top"
    order = sorted(range(len(runs)), key=lambda place: (run_rank(runs[place]), place))
    return kind, [runs[place] for place in order]


def run_files(copy, kind, run):
    spec = LIST_KINDS[kind]
    test, _sep, seed = run.partition(":")
    names = {"run": run, "test": test, "seed": seed}
    top = os.path.join(copy, "build")
    return (os.path.join(top, spec["log"].format(**names)),
            os.path.join(top, spec["result"].format(**names)))


def run_outcome(copy, kind, run):
    """A made run's outcome: passed, a check fired, or not run at all (None)."""
    log_path, result_path = run_files(copy, kind, run)
    if not os.path.exists(result_path):
        return None
    with open(result_path) as result:
        passed = bool(re.search(LIST_KINDS[kind]["pass"], result.read(), re.MULTILINE))
    fired = False
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as log:
            fired = bool(CHECK_FIRED.search(log.read()))
    return passed, fired


def make_runs(slots, copy, tree, kind, runs):
    spec = LIST_KINDS[kind]
    extra = [f"{spec['variable']}={' '.join(runs)}", *spec["extra"]]
    make(slots, copy, tree, spec["subset"], extra)
    return {run: run_outcome(copy, kind, run) for run in runs}


class Base:
    """Runs of one list kind on the unmutated snapshot, each made once when a row first asks
    for it. A run passes on the base when its result passes and no check fired."""

    def __init__(self, kind, build, tree, slots, batch):
        self.kind, self.tree, self.slots, self.batch = kind, tree, slots, batch
        self.copy = os.path.join(build, f"base_{kind}")
        shutil.rmtree(self.copy, ignore_errors=True)
        shutil.copytree(os.path.join(tree, "rtl"), os.path.join(self.copy, "rtl"))
        self.cond = threading.Condition()
        self.queue, self.asked, self.done = [], set(), {}
        self.stop = False
        self.worker = threading.Thread(target=self.serve, daemon=True)
        self.worker.start()

    def ask(self, runs):
        with self.cond:
            for run in runs:
                if run not in self.asked:
                    self.asked.add(run)
                    self.queue.append(run)
            self.cond.notify_all()

    def passed(self, run):
        self.ask([run])
        with self.cond:
            while run not in self.done:
                self.cond.wait()
            return self.done[run]

    def serve(self):
        while True:
            with self.cond:
                while not self.queue and not self.stop:
                    self.cond.wait()
                if self.stop:
                    return
                runs, self.queue = self.queue[:self.batch], self.queue[self.batch:]
            try:
                outcomes = make_runs(self.slots, self.copy, self.tree, self.kind, runs)
            except OSError as error:
                print(f"base {self.kind}: {error}", flush=True)
                outcomes = {run: None for run in runs}
            with self.cond:
                for run, outcome in outcomes.items():
                    self.done[run] = outcome is not None and outcome[0] and not outcome[1]
                self.cond.notify_all()

    def close(self):
        with self.cond:
            self.stop = True
            self.cond.notify_all()
        self.worker.join()
        clean(self.copy)
        failed = sorted(run for run, passed in self.done.items() if not passed)
        print(f"base {self.kind}: {len(self.done)} runs made, "
              f"{len(failed)} failing on the unmutated tree{': ' if failed else ''}"
              f"{', '.join(failed)}", flush=True)


def fired_logs(copy):
    """Run logs, by path below the copy's build folder, in which a check fired."""
    fired = set()
    top = os.path.join(copy, "build")
    for folder, _dirs, files in os.walk(top):
        for name in files:
            if name.endswith(".log") and name != "build.log":
                path = os.path.join(folder, name)
                with open(path, errors="replace") as log:
                    if CHECK_FIRED.search(log.read()):
                        fired.add(os.path.relpath(path, top))
    return fired


def clean(copy):
    """Keep a finished copy's test log and drop its RTL and build, to bound the disk a full
    table takes (a top-level build is about 300 MB)."""
    shutil.rmtree(os.path.join(copy, "rtl"), ignore_errors=True)
    shutil.rmtree(os.path.join(copy, "build"), ignore_errors=True)


def run_base(test, build, tree, slots):
    """A target that is not a list, whole on the unmutated snapshot: its return code and the
    logs that fail there."""
    copy = os.path.join(build, f"base_{test}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(tree, "rtl"), os.path.join(copy, "rtl"))
    code = make(slots, copy, tree, test)
    fired = fired_logs(copy)
    clean(copy)
    print(f"base {test} done: exit {code}, {len(fired)} runs with a failed check", flush=True)
    return code, fired


def mutant_copy(index, row, build, tree):
    """A copy of the snapshot's RTL with the row's line replaced, and where the line was."""
    unit, name, number, _kind, _operator, old, new, _test = row
    copy = os.path.join(build, f"m{index:02d}_{unit}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(tree, "rtl"), os.path.join(copy, "rtl"))
    name, line_no = find_line(copy, unit, name, number, old)
    if name is None:
        return copy, None
    target = os.path.join(copy, "rtl", name)
    with open(target) as source:
        lines = source.read().split("\n")
    lines[line_no - 1] = new
    with open(target, "w") as source:
        source.write("\n".join(lines))
    return copy, f"{name}:{line_no}"


def run_one(index, row, build, tree, slots):
    """A row on a target that is not a list: the whole target once."""
    test = row[7]
    copy, place = mutant_copy(index, row, build, tree)
    if place is None:
        return "LINE-GONE", set(), "-", ""
    # Each row is reported as it ends, so that a long run shows its progress.
    code = make(slots, copy, tree, test)
    fired = fired_logs(copy)
    clean(copy)
    if code == 0:
        print(f"row {index:02d} done at {place}: passed {test}", flush=True)
        return "SURVIVED", set(), place, ""
    print(f"row {index:02d} done at {place}: failed {test}, checks fired in "
          f"{', '.join(sorted(fired)) or 'no run'}", flush=True)
    return "failed", fired, place, ""


def run_list_row(index, row, build, tree, slots, kind, runs, base, batch):
    """A row on a list target: its runs in order, a batch at a time, up to the first run in
    which a check fires that passes on the base."""
    copy, place = mutant_copy(index, row, build, tree)
    if place is None:
        return "LINE-GONE", place or "-", ""
    made, failing = 0, []
    for start in range(0, len(runs), batch):
        chunk = runs[start:start + batch]
        base.ask(chunk)
        outcomes = make_runs(slots, copy, tree, kind, chunk)
        for run in chunk:
            outcome = outcomes[run]
            if outcome is None:
                clean(copy)
                print(f"row {index:02d} done at {place}: {run} was not made (build error) "
                      f"after {made} runs", flush=True)
                return "NO-KILL", place, f"build error at {run}"
            made += 1
            passed, fired = outcome
            if fired and base.passed(run):
                clean(copy)
                print(f"row {index:02d} done at {place}: killed in {run}, run {made} of "
                      f"{len(runs)}", flush=True)
                return "killed", place, run
            if not passed and base.passed(run):
                failing.append(run)
    clean(copy)
    if failing:
        print(f"row {index:02d} done at {place}: failed {', '.join(failing)} with no check "
              f"fired, in {made} runs", flush=True)
        return "NO-KILL", place, f"failed without a check: {', '.join(failing)}"
    print(f"row {index:02d} done at {place}: passed all {made} runs of {row[7]}", flush=True)
    return "SURVIVED", place, ""


def snapshot(build):
    """Copy the tree once, so that every run sees the same RTL and testbench while the work
    tree changes."""
    tree = os.path.join(build, "tree")
    shutil.rmtree(tree, ignore_errors=True)
    skip = {".git", "build"}
    shutil.copytree(ROOT, tree, ignore=lambda folder, names: [
        n for n in names if folder == ROOT and n in skip])
    return tree


def run(units, build, jobs, batch, only):
    rows = [(index, row) for index, row in enumerate(read_table())
            if (not units or row[0] in units) and (not only or index in only)]
    if only:
        rows.sort(key=lambda item: only.index(item[0]))
    if not rows:
        sys.exit("no mutant rows to run")
    build = os.path.abspath(build)
    os.makedirs(build, exist_ok=True)
    tree = snapshot(build)
    slots = Slots(build, jobs)
    tests = sorted({row[7] for _, row in rows})
    lists = {test: list_runs(tree, test) for test in tests}
    for test, found in lists.items():
        if found:
            print(f"{test}: {len(found[1])} runs, first {', '.join(found[1][:batch])}",
                  flush=True)
    list_batch = {kind: spec["batch"] or batch for kind, spec in LIST_KINDS.items()}
    bases = {kind: Base(kind, build, tree, slots, list_batch[kind])
             for kind in sorted({found[0] for found in lists.values() if found})}
    # Rows go in the order given, so the pool takes them as slots come free.
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        whole_jobs = {test: pool.submit(run_base, test, build, tree, slots)
                      for test in tests if not lists[test]}
        row_jobs = []
        for index, row in rows:
            found = lists[row[7]]
            if found:
                kind, runs = found
                row_jobs.append(pool.submit(run_list_row, index, row, build, tree, slots,
                                            kind, runs, bases[kind], list_batch[kind]))
            else:
                row_jobs.append(pool.submit(run_one, index, row, build, tree, slots))
        whole = {test: job.result() for test, job in whole_jobs.items()}
        results = [job.result() for job in row_jobs]
    for base in bases.values():
        base.close()
    # A kill is a check that fires in a run that passes on the unmutated tree. A build error or
    # a wall-clock time-out is no kill.
    verdicts = []
    for (_index, row), result in zip(rows, results):
        if lists[row[7]]:
            verdict, place, note = result
            kind = lists[row[7]][0]
            done = bases[kind].done
            if verdict != "killed" and not all(done[run] for run in lists[row[7]][1]
                                               if run in done):
                verdict = f"{verdict}, BASE-FAILED"
        else:
            verdict, fired, place, note = result
            base_code, base_fired = whole[row[7]]
            if verdict == "failed":
                verdict = "killed" if fired - base_fired else "NO-KILL"
            if verdict in ("SURVIVED", "NO-KILL") and base_code != 0:
                verdict = f"{verdict}, BASE-FAILED"
        verdicts.append((verdict, place, note))
    for test, (base_code, base_fired) in whole.items():
        if base_code != 0:
            print(f"base {test}: FAILED on the unmutated tree ({len(base_fired)} runs with a "
                  f"failed check), so only other runs can kill its rows")
    waived = read_waived()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"waived.tsv: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    proved = read_proved()
    known = read_known()
    failed = 0
    listed = 0
    for (index, row), (verdict, place, note) in zip(rows, verdicts):
        key = (row[1], row[2], row[5])
        if verdict == "SURVIVED" and key in waived:
            verdict = f"survived, waived: {waived[key]}"
        elif verdict == "SURVIVED" and (row[1], row[5]) in proved:
            verdict = f"survived, equiv: proved equivalent by {proved[(row[1], row[5])]}"
        elif verdict != "killed" and index in known:
            verdict = f"{verdict}, on the known-issues list"
            listed += 1
        elif verdict != "killed":
            failed += 1
        detail = f" ({note})" if note else ""
        print(f"mutant {index:02d} {row[0]:10s} {row[1]}:{row[2]} (run at {place}) {row[7]} "
              f"{verdict}{detail}")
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
    draw_cmd.add_argument("--extra", type=int, default=0,
                          help="rows beyond those the unit holds, after its logic changed")
    draw_cmd.add_argument("--lines", default="",
                          help="draw only from this line range of one file, as lfe_btb.v:370-420")
    draw_cmd.add_argument("--since", default=None,
                          help="with --extra, draw only among the lines changed since this revision")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_cmd.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                         help="rows at once, and job slots when not run under make")
    run_cmd.add_argument("--batch", type=int, default=3,
                         help="runs of a list made at once for one row")
    run_cmd.add_argument("--rows", default="",
                         help="run only these row numbers, in this order, as 3,15,16")
    run_cmd.add_argument("units", nargs="*")
    sub.add_parser("shares")
    args = parser.parse_args()
    if args.cmd == "draw":
        if args.since and not args.extra:
            sys.exit("--since needs --extra")
        draw(args.unit, args.test, args.extra, args.lines, args.since)
    elif args.cmd == "run":
        sys.exit(run(args.units, args.build, args.jobs, args.batch, [int(row) for row in args.rows.split(",") if row]))
    else:
        for unit, count in split_share().items():
            print(f"{unit}\t{count}")


if __name__ == "__main__":
    main()
