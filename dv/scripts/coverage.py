#!/usr/bin/env python3

import argparse
import collections
import pathlib
import re
import sys

LIMIT = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case"}
POINT = re.compile(r"^C '(.*)' (\d+)$")
KNOWN = re.compile(r"^- `([^`]+)`: ")
COVER_NAME = re.compile(r"\bcov_\w+")

failures = []


def fail(message):
    failures.append(message)
    print(f"FAIL  {message}")


def rtl_name(path):
    """The file's name under rtl/, or None for the testbench, checkers and macro models."""
    parts = pathlib.PurePath(path).parts
    if "rtl" not in parts:
        return None
    rest = parts[len(parts) - 1 - parts[::-1].index("rtl") + 1:]
    if len(rest) != 1:
        return None
    return "rtl/" + rest[0]


def line_set(spec):
    lines = set()
    for piece in filter(None, spec.split(",")):
        low, _, high = piece.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    points = []
    for number, text in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line {text[:60]!r}")
            continue
        pairs = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item]
        fields = dict(pair for pair in pairs if len(pair) == 2)
        if len(fields) != len(pairs) or not {"f", "l", "page"} <= fields.keys():
            fail(f"{path}:{number}: unparsed point {text[:60]!r}")
            continue
        points.append((fields, int(match.group(2))))
    return points


def read_units(path):
    units = {}
    for text in pathlib.Path(path).read_text().splitlines()[1:]:
        unit, files = text.split("\t")
        for name in files.split():
            units[name] = unit
    return units


def read_exclusions(path):
    rows = []
    for text in pathlib.Path(path).read_text().splitlines()[1:]:
        if text.strip():
            file, kind, source, reason = text.split("\t")
            if kind not in ("line", "cover") and kind not in BRANCH_KINDS or not reason.strip():
                fail(f"{path}: exclusion needs a point kind and a reason: {text!r}")
            rows.append((file, kind, source.strip(), reason))
    return rows


def read_known(path):
    text = pathlib.Path(path).read_text()
    section = text.partition("\n## Known issues\n")[2].partition("\n## ")[0]
    return {m.group(1) for m in map(KNOWN.match, section.splitlines()) if m}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--plans", nargs="*", default=[])
    parser.add_argument("--merged", required=True)
    parser.add_argument("--uncovered")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    # DATA FILES
    # A run that stops on a failed check writes no data, so a run on the known-issues list
    # (by its own name, as coverage-<run> or as <testbench>-<test>-<seed>) may leave none.
    known = read_known(args.known)
    missing = [pathlib.Path(path) for path in args.data if not pathlib.Path(path).is_file()]
    for path in missing:
        names = {path.stem, f"coverage-{path.stem}",
                 f"{path.parent.name}-{path.stem.replace('.', '-')}"}
        if names & known:
            print(f"KNOWN no data file {path} ({', '.join(sorted(names & known))})")
        else:
            fail(f"no data file {path}")
    print(f"{len(args.data) - len(missing)} of {len(args.data)} data files merged")
    if not pathlib.Path(args.merged).is_file():
        sys.exit(f"coverage: no merged data file {args.merged}")
    points = read_points(args.merged)
    units = read_units(args.units)

    # POINTS OF THE RTL
    rtl = []
    covers = collections.defaultdict(int)
    for fields, count in points:
        kind = fields["page"].partition("/")[0]
        if kind == "v_user":
            covers[(fields.get("o", "cover"), fields["f"], int(fields["l"]))] += count
            continue
        name = rtl_name(fields["f"])
        if name is None:
            continue
        if kind not in ("v_line", "v_branch"):
            fail(f"{name}:{fields['l']}: point of unknown kind {fields['page']}")
            continue
        if name not in units:
            fail(f"{name} holds coverage points but belongs to no unit in {args.units}")
            units[name] = "unassigned"
        rtl.append((name, int(fields["l"]), fields, count))

    # EXCLUSIONS
    # A row removes the points that start on its line, every point for "line" and the points
    # of one branch kind otherwise.
    # A "cover" row names a checker cover by its label, one that a proof shows unreachable, so
    # its count must stay at 0.
    excluded = set()
    excluded_covers = set()
    for file, kind, source, reason in read_exclusions(args.exclusions):
        if kind == "cover":
            named = {key for key in covers
                     if key[0] == source and pathlib.PurePath(key[1]).as_posix().endswith(file)}
            if not named:
                fail(f"exclusion matches no cover point: {file}: {source!r}")
            for key in named:
                if covers[key]:
                    fail(f"excluded cover {key[0]} was reached {covers[key]} times: {reason}")
            excluded_covers |= named
            continue
        text = pathlib.Path(file).read_text().splitlines()
        where = {number for number, line in enumerate(text, 1) if line.strip() == source}
        hits = {index for index, (name, line, fields, _) in enumerate(rtl)
                if name == file and line in where and kind in ("line", fields.get("o"))}
        if not hits:
            fail(f"exclusion matches no {kind} point: {file}: {source!r}")
        excluded |= hits

    # LINES AND BRANCHES
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    all_lines, all_branches = set(), set()
    for index, (name, line, fields, count) in enumerate(rtl):
        keys = {(name, number) for number in line_set(fields.get("S", ""))}
        branch = (name, line, int(fields.get("n", 0)), fields.get("o"))
        all_lines |= keys
        if fields.get("o") in BRANCH_KINDS:
            all_branches.add(branch)
        if index in excluded:
            continue
        for key in keys:
            lines[key] += count
        if fields.get("o") in BRANCH_KINDS:
            branches[branch] += count
    print(f"exclusions removed {len(all_lines) - len(lines)} lines and "
          f"{len(all_branches) - len(branches)} branches")

    # PER UNIT
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        totals[units[name]][0] += count > 0
        totals[units[name]][1] += 1
    for (name, *_), count in branches.items():
        totals[units[name]][2] += count > 0
        totals[units[name]][3] += 1
    print(f"{'unit':<16}{'lines':>16}{'%':>8}{'branches':>16}{'%':>8}")
    for unit in sorted(set(units.values())):
        line_hit, line_all, branch_hit, branch_all = totals[unit]
        if not line_all and not branch_all:
            print(f"{unit:<16}{'no points':>16}")
            continue
        line_pct = 100.0 * line_hit / line_all if line_all else 100.0
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        verdict = "" if line_pct >= LIMIT and branch_pct >= LIMIT else "  below 90 %"
        print(f"{unit:<16}{line_hit:>8}/{line_all:<7}{line_pct:>8.1f}"
              f"{branch_hit:>8}/{branch_all:<7}{branch_pct:>8.1f}{verdict}")
        if verdict:
            fail(f"{unit}: {line_pct:.1f} % of lines and {branch_pct:.1f} % of branches")

    if args.uncovered:
        with open(args.uncovered, "w") as out:
            sources = {}
            for name, line in sorted(key for key, count in lines.items() if not count):
                source = sources.setdefault(name, pathlib.Path(name).read_text().splitlines())
                out.write(f"{name}:{line}: line: {source[line - 1].strip()}\n")
            for name, line, column, kind in sorted(k for k, count in branches.items() if not count):
                source = sources.setdefault(name, pathlib.Path(name).read_text().splitlines())
                out.write(f"{name}:{line}: {kind}: {source[line - 1].strip()}\n")
        print(f"uncovered lines and branches listed in {args.uncovered}")

    # COVER POINTS
    planned = set()
    for plan in args.plans:
        planned.update(COVER_NAME.findall(pathlib.Path(plan).read_text()))
    seen = set()
    print("cover points:")
    for (name, file, line), count in sorted(covers.items()):
        note = "  (excluded)" if (name, file, line) in excluded_covers else ""
        print(f"  {count:>10}  {name}  {file}:{line}{note}")
        seen.add(name)
        if name.startswith("cov_") and count == 0:
            if name in known:
                print(f"KNOWN {name} never reached")
            else:
                fail(f"required cover {name} never reached")
    for name in sorted(planned - seen):
        fail(f"required cover {name} is named in the plans but is not in the data")

    if failures:
        sys.exit(f"coverage: {len(failures)} failures")
    print("coverage: pass")


if __name__ == "__main__":
    main()
