#!/usr/bin/env python3
import argparse
import os
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
KINDS = ["reg2reg", "in2reg", "reg2out", "in2out"]


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as report:
        lines = report.read().splitlines()
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: empty")
    return lines


def unparsed(path, number, line):
    return ReportError(f"{path}:{number}: cannot parse: {line!r}")


# RESULTS
RESULT_FIELDS = [
    ("cells", re.compile(r"^cells (\d+)$"), int),
    ("registers", re.compile(r"^registers (\d+)$"), int),
    ("area", re.compile(rf"^area ({NUMBER})$"), float),
    ("worst", re.compile(rf"^worst slack ({NUMBER})$"), float),
    ("total", re.compile(rf"^total negative slack ({NUMBER})$"), float),
]
RESULT_OTHER = [
    re.compile(r"^# generated-by: .+$"),
    re.compile(r"^slacks are by ideal clocks and wires by fan-out alone, before any repair; .+$"),
    re.compile(rf"^cpu {NUMBER} s$"),
    re.compile(r"^peak memory \d+ MB$"),
]


def parse_results(path):
    found = {}
    for number, line in enumerate(read_lines(path), start=1):
        for name, pattern, kind in RESULT_FIELDS:
            match = pattern.match(line)
            if match:
                found[name] = kind(match.group(1))
                break
        else:
            if not any(pattern.match(line) for pattern in RESULT_OTHER):
                raise unparsed(path, number, line)
    for name, _pattern, _kind in RESULT_FIELDS:
        if name not in found:
            raise ReportError(f"{path}: no line for {name}")
    return found


# CLOCKS
def parse_clocks(path):
    clocks = {}
    for number, line in enumerate(read_lines(path), start=1):
        match = re.match(rf"^clock (\S+) period ({NUMBER})$", line)
        if not match:
            raise unparsed(path, number, line)
        clocks[match.group(1)] = float(match.group(2))
    return clocks


# CELL USAGE
CELL_LINES = [
    re.compile(rf"^\s+\d+\s+{NUMBER}\s+\S+$"),
    re.compile(r"^\s+\d+\s+-\s+(ports|port bits|submodules)$"),
    re.compile(r"^\s+\d+\s+-\s+\S+$"),
    re.compile(rf"^\s+Chip area for (top )?module '\\\S+': {NUMBER}$"),
    re.compile(rf"^\s+of which used for sequential elements: {NUMBER} \({NUMBER}%\)$"),
    re.compile(r"^$"),
]


def parse_cells(path):
    modules = {}
    module = None
    for number, line in enumerate(read_lines(path), start=1):
        header = re.match(r"^=== (.+) ===$", line)
        total = re.match(rf"^\s+(\d+)\s+({NUMBER}) cells$", line)
        if header:
            module = header.group(1)
        elif total and module is not None:
            modules[module] = (int(total.group(1)), float(total.group(2)))
        elif not any(pattern.match(line) for pattern in CELL_LINES):
            raise unparsed(path, number, line)
    if "design hierarchy" not in modules:
        raise ReportError(f"{path}: no section for the design hierarchy")
    return modules


# UNITS
def parse_units(path):
    units = {}
    for number, line in enumerate(read_lines(path), start=1):
        match = re.match(rf"^unit (\S+) cells (\d+) area ({NUMBER})$", line)
        if not match:
            raise unparsed(path, number, line)
        units[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    return units


# PORTS
PORT_CLASSES = ("clock", "timed", "false_path", "unread", "constant", "untimed")


def parse_ports(path):
    """Port bits by class. The closing count shows that the report is whole."""
    ports = {name: [] for name in PORT_CLASSES}
    listed = 0
    total = None
    for number, line in enumerate(read_lines(path), start=1):
        port = re.match(rf"^port (\S+) (input|output) ({'|'.join(PORT_CLASSES)})$", line)
        count = re.match(r"^ports (\d+)$", line)
        if port and total is None:
            ports[port.group(3)].append(port.group(1))
            listed += 1
        elif count and total is None:
            total = int(count.group(1))
        else:
            raise unparsed(path, number, line)
    if total is None or total != listed:
        raise ReportError(f"{path}: {listed} ports listed, and no closing count that agrees")
    if not ports["clock"]:
        raise ReportError(f"{path}: no clock port")
    if not ports["timed"]:
        raise ReportError(f"{path}: no timed port")
    return ports


# LOG
def check_log(path):
    """Constraints that synthesis could not apply only warn there, so they fail here."""
    for number, line in enumerate(read_lines(path), start=1):
        if re.search(r"\[SDC-\d+\]|^ERROR", line):
            raise ReportError(f"{path}:{number}: {line.strip()}")


# LAYOUT ESTIMATE
ESTIMATE_LINES = [
    re.compile(rf"^Module \S+: period {NUMBER}, of which the aim leaves {NUMBER} unused$"),
    re.compile(r"^Figures \(ps, fF\): .+$"),
    re.compile(r"^Times count from the edge at the registers\. .+$"),
    re.compile(r"^Cells have no names here: .+$"),
    re.compile(r"^\s+arrival\s+load\s+slew\s+pins\s+cell$"),
    re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+\s+\S+ \(.*\)$"),
    re.compile(r"^Operators that were built whole, .+:$"),
    re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+ bits, .+$"),
    re.compile(r"^$"),
]
ESTIMATE_PATH = re.compile(
    rf"^Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
    rf"is needed at {NUMBER}, slack ({NUMBER})$")


def parse_estimate(path):
    paths = []
    for number, line in enumerate(read_lines(path), start=1):
        match = ESTIMATE_PATH.match(line)
        if match:
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
        elif not any(pattern.match(line) for pattern in ESTIMATE_LINES):
            raise unparsed(path, number, line)
    if not paths:
        raise ReportError(f"{path}: no path")
    return min(paths)


# DESIGN RULES
def parse_design_rules(path):
    counts = {}
    for number, line in enumerate(read_lines(path), start=1):
        match = re.match(r"^(max_slew|max_capacitance|max_fanout): (\d+) nets are over the limit$",
                         line)
        if match:
            counts[match.group(1)] = int(match.group(2))
        elif not re.match(rf"^\s+\S+: {NUMBER}, limit {NUMBER}$", line):
            raise unparsed(path, number, line)
    for rule in ("max_slew", "max_capacitance", "max_fanout"):
        if rule not in counts:
            raise ReportError(f"{path}: no line for {rule}")
    return counts


# TIMING PATHS
PATH_ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
PATH_STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_DELAY = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+(input|output) delay and latency$")
PATH_STEP = re.compile(
    rf"^\s+{NUMBER}\s+{NUMBER}\s+[\^v]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+(.+?) \((\S+)\) (\S+)$")
PATH_ARRIVAL = re.compile(rf"^\s+({NUMBER})\s+arrival at (\S+) \((\S+)\)$")
PATH_REQUIRED = re.compile(rf"^\s+({NUMBER})\s+required$")
PATH_SLACK = re.compile(rf"^\s+({NUMBER})\s+slack \((met|violated)\)$")


def parse_path(path):
    lines = read_lines(path)
    if [line for line in lines if line.strip()] == ["no path is found"]:
        return None
    found = {"levels": 0}
    steps = []
    for number, line in enumerate(lines, start=1):
        endpoint = PATH_ENDPOINT.match(line)
        startpoint = PATH_STARTPOINT.match(line)
        step = PATH_STEP.match(line)
        arrival = PATH_ARRIVAL.match(line)
        required = PATH_REQUIRED.match(line)
        slack = PATH_SLACK.match(line)
        if endpoint:
            if "end" in found:
                raise ReportError(f"{path}:{number}: a second path, one was asked for")
            found["end"] = endpoint.group(1)
            found["slack"] = float(endpoint.group(2))
        elif startpoint:
            found["start"] = startpoint.group(1)
        elif step:
            steps.append(step.group(1))
        elif arrival:
            found["arrival"] = float(arrival.group(1))
        elif required:
            found["required"] = float(required.group(1))
        elif slack:
            found["final_slack"] = float(slack.group(1))
        elif not (PATH_HEADER.match(line) or PATH_DELAY.match(line) or not line.strip()):
            raise unparsed(path, number, line)
    for name in ("end", "start", "arrival", "required", "final_slack"):
        if name not in found:
            raise ReportError(f"{path}: no line for the path's {name.replace('_', ' ')}")
    if abs(found["slack"] - found["final_slack"]) > 1e-3 or \
       abs(found["required"] - found["arrival"] - found["slack"]) > 2e-3:
        raise ReportError(f"{path}: slack, arrival and required time disagree")
    # logic levels: the cells after the launching register, macro or port
    gates = [pins for pins in steps if " -> " in pins]
    if gates and gates[0].split(" -> ")[0] == found["start"]:
        gates = gates[1:]
    found["levels"] = len(gates)
    return found


# FAILING ENDPOINTS
FAILING_LINE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")


def parse_failing(path):
    """Endpoints with a negative slack, as (endpoint, slack, startpoint)."""
    failing = []
    for number, line in enumerate(read_lines(path), start=1):
        match = FAILING_LINE.match(line)
        if match:
            failing.append((match.group(1), float(match.group(2)), match.group(3)))
        elif line.strip() and line.strip() != "no path is found":
            raise unparsed(path, number, line)
    return failing


def bus_text(ports):
    """Port bits grouped by bus, as name (bits)."""
    if not ports:
        return "none"
    counts = {}
    for port in ports:
        counts[re.sub(r"\[\d+\]$", "", port)] = counts.get(re.sub(r"\[\d+\]$", "", port), 0) + 1
    return ", ".join(f"{name} ({bits})" if bits > 1 else name for name, bits in counts.items())


def worst_of(paths):
    timed = [path for path in paths if path is not None]
    return min(timed, key=lambda path: path["slack"]) if timed else None


def path_text(path):
    if path is None:
        return "none"
    return (f"{path['slack']:9.2f}  {path['levels']:6d}  "
            f"{path['start'].rsplit('/', 1)[0]} -> {path['end']}")


def summarize(out, units):
    results = parse_results(os.path.join(out, "results.txt"))
    clocks = parse_clocks(os.path.join(out, "clocks.txt"))
    if "clk" not in clocks:
        raise ReportError(f"{out}/clocks.txt: no clock clk")
    period = clocks["clk"]
    modules = parse_cells(os.path.join(out, "cells.txt"))
    estimate, estimate_start, estimate_end = parse_estimate(os.path.join(out, "estimate.txt"))
    rules = parse_design_rules(os.path.join(out, "design_rules.txt"))

    check_log(os.path.join(out, "synth.log"))
    ports = parse_ports(os.path.join(out, "ports.txt"))
    sizes = parse_units(os.path.join(out, "units.txt"))
    kinds = {kind: parse_path(os.path.join(out, "paths", f"{kind}.txt")) for kind in KINDS}
    failing = parse_failing(os.path.join(out, "paths", "failing.txt"))
    failing_in = {unit: 0 for unit in units}
    for endpoint, _slack, _start in failing:
        unit = endpoint.split("/", 1)[0]
        if unit in failing_in:
            failing_in[unit] += 1
    unit_paths = {}
    for unit in units:
        if unit not in sizes:
            raise ReportError(f"{out}/units.txt: no line for {unit}")
        worst = worst_of([parse_path(os.path.join(out, "paths", f"{unit}_{how}.txt"))
                          for how in ("from", "through")])
        if worst is None:
            raise ReportError(f"{unit}: no timed path starts in, passes or ends in the unit")
        unit_paths[unit] = worst

    # the four kinds together hold the design's worst path
    overall = worst_of(list(kinds.values()))
    if overall is None or abs(overall["slack"] - results["worst"]) > 1e-3:
        raise ReportError("the worst path of the four kinds is not the design's worst slack")

    total_cells, total_area = modules["design hierarchy"]
    lines = [
        f"Synthesis at the slow corner, clock clk {period:.0f} ps",
        "",
        f"cells          {total_cells} ({results['registers']} registers)",
        f"area           {total_area:.1f} um2, macros included",
        f"netlist        worst slack {results['worst']:.2f} ps, total negative slack "
        f"{results['total']:.2f} ps (ideal clock, wires by fan-out, before layout)",
        f"estimate       worst slack {estimate:.2f} ps with the layout's wires, clock tree and "
        f"buffers ({estimate_start} -> {estimate_end})",
        f"design rules   nets over max_slew {rules['max_slew']}, max_capacitance "
        f"{rules['max_capacitance']}, max_fanout {rules['max_fanout']}",
        f"ports          {len(ports['timed'])} timed, clock {bus_text(ports['clock'])}, "
        f"false path {bus_text(ports['false_path'])}",
        f"               unread {bus_text(ports['unread'])}",
        f"               constant {bus_text(ports['constant'])}",
        f"untimed        {bus_text(ports['untimed'])} (read or driven by the netlist, "
        "with no port delay)",
        f"failing        {len(failing)} endpoints with a negative slack (paths/failing.txt)",
        "",
        "Worst path of each unit (starting in, passing or ending in it), netlist timing, and the",
        "failing endpoints inside the unit:",
        f"{'unit':15s} {'cells':>7s} {'area':>9s} {'failing':>7s}  {'slack':>9s}  {'levels':>6s}  "
        "start -> end",
    ]
    for unit in units:
        cells, area = sizes[unit]
        lines.append(f"{unit:15s} {cells:7d} {area:9.1f} {failing_in[unit]:7d}  "
                     f"{path_text(unit_paths[unit])}")
    lines += ["", f"{'kind':25s}  {'slack':>9s}  {'levels':>6s}  start -> end"]
    for kind in KINDS:
        lines.append(f"{kind:25s}  {path_text(kinds[kind])}")

    met = results["worst"] >= 0 and estimate >= 0
    worst = min(results["worst"], estimate)
    timed = not ports["untimed"]
    verdict = "PASS" if met and timed else "FAIL"
    result = f"result {verdict}: {period:.0f} ps " + ("met" if met else f"missed by {-worst:.2f} ps")
    if not timed:
        result += f", {len(ports['untimed'])} port bits untimed"
    lines += ["", result]
    return "\n".join(lines) + "\n", met and timed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", required=True, help="instance:module pairs")
    args = parser.parse_args()
    try:
        units = [unit.split(":")[0] for unit in args.units.split()]
        text, met = summarize(args.out, units)
    except ReportError as error:
        print(f"synth: {error}", file=sys.stderr)
        return 2
    with open(os.path.join(args.out, "summary.txt"), "w") as summary:
        summary.write(text)
    sys.stdout.write(text)
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
