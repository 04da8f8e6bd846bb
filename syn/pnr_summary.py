#!/usr/bin/env python3
import argparse
import os
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
REPORT_DIR = os.path.join("flow", "reports", "asap7", "lfe", "base")

SIGNOFF_FIELDS = {
    "setup_slack_wc": float,
    "hold_slack_bc": float,
    "core_area_um2": float,
    "cell_area_um2": float,
    "macro_area_um2": float,
    "utilization_percent": float,
    "macro_count": int,
    "antenna_violations": int,
}

DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox\s*=|congestion information|comment:).*$")
DRC_START = re.compile(r"^violation type: .+$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as report:
        return report.read().splitlines()


def parse_signoff(path):
    figures = {}
    for number, line in enumerate(read_lines(path), start=1):
        match = re.match(rf"^(\w+) ({NUMBER})$", line)
        if not match or match.group(1) not in SIGNOFF_FIELDS:
            raise ReportError(f"{path}:{number}: cannot parse: {line!r}")
        figures[match.group(1)] = SIGNOFF_FIELDS[match.group(1)](match.group(2))
    missing = [name for name in SIGNOFF_FIELDS if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


# The router writes one block a violation, and an empty file when there is none.
def parse_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), start=1):
        if DRC_START.match(line):
            count += 1
        elif not (DRC_DETAIL.match(line) or not line.strip()):
            raise ReportError(f"{path}:{number}: cannot parse: {line!r}")
    return count


def parse_cells(path):
    for line in read_lines(path):
        match = re.match(rf"^\s*(\d+)\s+(?:{NUMBER}\s+)?cells$", line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no cell count")


# PORT BUDGETS
# The flow writes the constraints it timed with back out, one port bit and one bound a line.
SDC_DELAY = re.compile(
    rf"^set_(input|output)_delay ({NUMBER}) (.*)\[get_ports \{{([^}}]+)\}}\]$")
SDC_CLOCK = re.compile(r"^create_clock .*\[get_ports \{([^}]+)\}\]$")
VERILOG_PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;$")


def sdc_commands(path):
    commands = []
    pending = ""
    for line in read_lines(path):
        if line.endswith("\\"):
            pending += line[:-1]
            continue
        commands.append((pending + line).strip())
        pending = ""
    return commands


def parse_port_delays(path):
    """Clock ports, and every delay bound of each port bit as {(kind, bound): [values]}."""
    clocks = set()
    delays = {}
    for command in sdc_commands(path):
        clock = SDC_CLOCK.match(command)
        delay = SDC_DELAY.match(command)
        if clock:
            clocks.update(clock.group(1).split())
        elif delay:
            options = delay.group(3).split()
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in options]
            for port in delay.group(4).split():
                for bound in bounds or ["min", "max"]:
                    delays.setdefault(port, {}).setdefault((delay.group(1), bound), []).append(
                        float(delay.group(2)))
    return clocks, delays


def parse_ports(path):
    """Port bits of the top module of a flat netlist, as {name: direction}."""
    ports = {}
    for line in read_lines(path):
        if line.startswith("endmodule"):
            break
        match = VERILOG_PORT.match(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            ports[name] = direction
            continue
        step = 1 if int(high) >= int(low) else -1
        for bit in range(int(low), int(high) + step, step):
            ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{path}: no port")
    return ports


# Units are laid out apart, so a wire between two of them meets hold only if the driver keeps its
# output until the earliest arrival that the receiver's inputs assume.
def check_port_budgets(sdc_path, netlist_path):
    clocks, delays = parse_port_delays(sdc_path)
    ports = parse_ports(netlist_path)
    found = []
    inputs = [port for port, direction in ports.items() if direction == "input"]
    outputs = [port for port, direction in ports.items() if direction == "output"]
    for kind, names in (("input", [port for port in inputs if port not in clocks]),
                        ("output", outputs)):
        for bound in ("min", "max"):
            missing = [port for port in names if (kind, bound) not in delays.get(port, {})]
            if missing:
                found.append(f"{len(missing)} {kind}s with no {bound} delay ({missing[0]})")
    input_min = [value for port in inputs
                 for value in delays.get(port, {}).get(("input", "min"), [])]
    if not input_min:
        return found or ["no min input delay"]
    assumed = max(input_min)
    short = {}
    for port in outputs:
        values = delays.get(port, {}).get(("output", "min"))
        if values and (max(values) >= 0 or max(values) > -assumed):
            short[port] = max(values)
    if short:
        port = next(iter(short))
        found.append(f"{len(short)} outputs with a min delay above {-assumed:+.1f} ps "
                     f"({port} {short[port]:+.1f} ps)")
    return found


def summarize(out, unit):
    unit_dir = os.path.join(out, unit)
    report_dir = os.path.join(unit_dir, REPORT_DIR)
    figures = parse_signoff(os.path.join(report_dir, "lfe_signoff.rpt"))
    figures["drc_violations"] = parse_drc(os.path.join(report_dir, "5_route_drc.rpt"))
    figures["cells"] = parse_cells(os.path.join(unit_dir, "synth", "cells.txt"))
    result_dir = os.path.join(unit_dir, "flow", "results", "asap7", "lfe", "base")
    gds = os.path.join(result_dir, "6_final.gds")
    if not os.path.isfile(gds):
        raise ReportError(f"{gds}: missing")
    figures["port_budgets"] = check_port_budgets(os.path.join(result_dir, "6_final.sdc"),
                                                 os.path.join(result_dir, "6_final.v"))
    return figures


def violations(figures):
    found = []
    if figures["setup_slack_wc"] < 0:
        found.append("setup")
    if figures["hold_slack_bc"] < 0:
        found.append("hold")
    if figures["drc_violations"] > 0:
        found.append("DRC")
    if figures["antenna_violations"] > 0:
        found.append("antenna")
    found += [f"port budgets, {problem}" for problem in figures["port_budgets"]]
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", required=True)
    args = parser.parse_args()

    header = (f"{'unit':<14} {'cells':>7} {'setup WC ps':>11} {'hold BC ps':>10} "
              f"{'core um2':>9} {'util %':>6} {'macros':>6} {'DRC':>4} {'antenna':>7}  result")
    lines = [header]
    failed = False
    for unit in args.units.split():
        try:
            figures = summarize(args.out, unit)
        except ReportError as error:
            lines.append(f"{unit:<14} FAIL: {error}")
            failed = True
            continue
        found = violations(figures)
        failed |= bool(found)
        result = "FAIL: " + ", ".join(found) if found else "pass"
        lines.append(
            f"{unit:<14} {figures['cells']:>7} {figures['setup_slack_wc']:>11.1f} "
            f"{figures['hold_slack_bc']:>10.1f} {figures['core_area_um2']:>9.1f} "
            f"{figures['utilization_percent']:>6.1f} {figures['macro_count']:>6} "
            f"{figures['drc_violations']:>4} {figures['antenna_violations']:>7}  {result}")

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as summary:
        summary.write(text)
    sys.stdout.write(text)
    return 2 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
