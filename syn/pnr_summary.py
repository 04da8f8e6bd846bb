#!/usr/bin/env python3
import argparse
import os
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
REPORT_DIR = os.path.join("flow", "reports", "asap7", "lfe", "base")
RESULT_DIR = os.path.join("flow", "results", "asap7", "lfe", "base")

# TARGETS
# The stated clock and the port budgets of the top's constraints, which every unit must be
# timed with. A unit may be held to a tighter budget, never to a looser one.
CLOCK_PERIOD_PS = 2500.0
PORT_MAX_DELAY_PS = 0.2 * CLOCK_PERIOD_PS
INPUT_MIN_DELAY_PS = 50.0

SLACKS = ("setup_slack_wc", "setup_slack_bc", "hold_slack_wc", "hold_slack_bc")

SIGNOFF_FIELDS = {
    "clock_period_ps": float,
    "clock_count": int,
    "setup_slack_wc": float,
    "setup_slack_bc": float,
    "hold_slack_wc": float,
    "hold_slack_bc": float,
    "timing_check_failed": int,
    "unrouted_nets": int,
    "design_routed": int,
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
        if match.group(1) in figures:
            raise ReportError(f"{path}:{number}: {match.group(1)} given twice")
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
# Any command outside this list (a path exception, a derate, a second clock) fails the unit.
SDC_COMMANDS = ("current_design", "create_clock", "set_input_delay", "set_output_delay",
                "set_propagated_clock", "set_max_transition", "set_max_capacitance",
                "set_max_fanout")
SDC_DELAY = re.compile(
    rf"^set_(input|output)_delay ({NUMBER}) (.*)\[get_ports \{{([^}}]+)\}}\]$")
SDC_CLOCK = re.compile(
    rf"^create_clock -name (\S+) -period ({NUMBER})(?: \[get_ports \{{([^}}]+)\}}\])?$")
VERILOG_PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;$")
VERILOG_HEADER = re.compile(r"^module\s+\S+\s*\(([^;]*)\);", re.MULTILINE)


def sdc_commands(path):
    commands = []
    pending = ""
    for line in read_lines(path):
        if line.endswith("\\"):
            pending += line[:-1]
            continue
        command = (pending + line).strip()
        pending = ""
        if command and not command.startswith("#"):
            commands.append(command)
    return commands


def parse_port_delays(path):
    """Clock periods and ports, and every delay bound of each port bit as {(kind, bound): [values]}."""
    periods = []
    clocks = set()
    delays = {}
    for command in sdc_commands(path):
        name = command.split()[0]
        if name not in SDC_COMMANDS:
            raise ReportError(f"{path}: {name} is not allowed at sign-off: {command[:80]!r}")
        clock = SDC_CLOCK.match(command)
        delay = SDC_DELAY.match(command)
        if clock:
            periods.append(float(clock.group(2)))
            clocks.update((clock.group(3) or "").split())
        elif delay:
            options = delay.group(3).split()
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in options]
            for port in delay.group(4).split():
                for bound in bounds or ["min", "max"]:
                    delays.setdefault(port, {}).setdefault((delay.group(1), bound), []).append(
                        float(delay.group(2)))
        elif name in ("create_clock", "set_input_delay", "set_output_delay"):
            raise ReportError(f"{path}: cannot parse: {command[:80]!r}")
    return periods, clocks, delays


def parse_ports(path):
    """Port bits of the top module of a flat netlist, as {name: direction}."""
    lines = read_lines(path)
    header = VERILOG_HEADER.search("\n".join(lines))
    if not header:
        raise ReportError(f"{path}: no module header")
    names = {name.strip() for name in header.group(1).split(",") if name.strip()}
    declared = set()
    ports = {}
    for line in lines:
        if line.startswith("endmodule"):
            break
        match = VERILOG_PORT.match(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        declared.add(name)
        if high is None:
            ports[name] = direction
            continue
        step = 1 if int(high) >= int(low) else -1
        for bit in range(int(low), int(high) + step, step):
            ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{path}: no port")
    if declared != names:
        unread = sorted(names ^ declared)
        raise ReportError(f"{path}: {len(unread)} ports in the header but not declared, "
                          f"or declared but not in the header ({unread[0]})")
    return ports


# Units are laid out apart, so a wire between two of them meets hold only if the driver keeps its
# output until the earliest arrival that the receiver's inputs assume.
def check_port_budgets(sdc_path, netlist_path):
    periods, clocks, delays = parse_port_delays(sdc_path)
    ports = parse_ports(netlist_path)
    found = []
    if periods != [CLOCK_PERIOD_PS]:
        found.append(f"clocks of {periods} ps written, not one of {CLOCK_PERIOD_PS:.0f} ps")
    inputs = [port for port, direction in ports.items() if direction == "input"]
    outputs = [port for port, direction in ports.items() if direction == "output"]
    for kind, names in (("input", [port for port in inputs if port not in clocks]),
                        ("output", outputs)):
        for bound in ("min", "max"):
            missing = [port for port in names if (kind, bound) not in delays.get(port, {})]
            if missing:
                found.append(f"{len(missing)} {kind}s with no {bound} delay ({missing[0]})")
        loose = [port for port in names
                 if max(delays.get(port, {}).get((kind, "max"), [PORT_MAX_DELAY_PS]))
                 < PORT_MAX_DELAY_PS]
        if loose:
            found.append(f"{len(loose)} {kind}s with a max delay under "
                         f"{PORT_MAX_DELAY_PS:.0f} ps ({loose[0]})")
    late = [port for port in inputs
            if min(delays.get(port, {}).get(("input", "min"), [INPUT_MIN_DELAY_PS]))
            > INPUT_MIN_DELAY_PS]
    if late:
        found.append(f"{len(late)} inputs with a min delay over {INPUT_MIN_DELAY_PS:.0f} ps "
                     f"({late[0]})")
    input_min = [value for port in inputs
                 for value in delays.get(port, {}).get(("input", "min"), [])]
    if not input_min:
        return found or ["no min input delay"]
    assumed = max(max(input_min), INPUT_MIN_DELAY_PS)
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


def non_empty(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"{path}: missing or empty")
    return path


def summarize(out, unit):
    unit_dir = os.path.join(out, unit)
    report_dir = os.path.join(unit_dir, REPORT_DIR)
    result_dir = os.path.join(unit_dir, RESULT_DIR)
    figures = parse_signoff(os.path.join(report_dir, "lfe_signoff.rpt"))
    figures["drc_violations"] = parse_drc(os.path.join(report_dir, "5_route_drc.rpt"))
    figures["cells"] = parse_cells(os.path.join(unit_dir, "synth", "cells.txt"))

    # The parasitics file shows that sign-off timed extracted wires, not estimates.
    non_empty(os.path.join(result_dir, "6_final.gds"))
    non_empty(os.path.join(result_dir, "6_final.spef"))
    figures["port_budgets"] = check_port_budgets(os.path.join(result_dir, "6_final.sdc"),
                                                 os.path.join(result_dir, "6_final.v"))
    return figures


def violations(figures):
    found = []
    if figures["clock_count"] != 1 or figures["clock_period_ps"] != CLOCK_PERIOD_PS:
        found.append(f"clock ({figures['clock_count']} clocks, "
                     f"{figures['clock_period_ps']:.0f} ps)")
    for slack in SLACKS:
        check = slack.replace("_slack_", " ").replace("wc", "WC").replace("bc", "BC")
        if figures[slack] < 0:
            found.append(check)
        # A slack of a whole period or more means that no path of the kind was timed.
        elif figures[slack] >= CLOCK_PERIOD_PS:
            found.append(f"{check} untimed")
    if figures["timing_check_failed"]:
        found.append("unclocked or unconstrained ends (lfe_check_setup.rpt)")
    if figures["unrouted_nets"] > 0 or figures["design_routed"] != 1:
        found.append("unrouted nets")
    if figures["drc_violations"] > 0:
        found.append("DRC")
    if figures["antenna_violations"] > 0:
        found.append("antenna")
    found += [f"port budgets, {problem}" for problem in figures["port_budgets"]]
    return found


# COVERAGE
# Every unit that the top instantiates must be laid out, whole or as the glue that its own
# synthesis made with some of its sub-units as black boxes, together with those sub-units.
INSTANCE = re.compile(r"^\s*(lfe_\w+)\s*(#|\w+\s*\()", re.MULTILINE)


def instantiated(rtl_dir, module):
    path = os.path.join(rtl_dir, f"{module}.v")
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as source:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", source.read(), flags=re.DOTALL)
    modules = {match.group(1) for match in INSTANCE.finditer(text)}
    if not modules:
        raise ReportError(f"{path}: no unit instance")
    return modules


def uncovered(out, rtl_dir, top, units):
    missing = []
    for module in sorted(instantiated(rtl_dir, top)):
        if module in units:
            continue
        glue = f"{module}_glue"
        if glue not in units:
            missing.append(module)
            continue
        parts = [line.strip() for line in
                 read_lines(os.path.join(out, glue, "synth", "net", "parts.txt")) if line.strip()]
        strangers = sorted(set(parts) - instantiated(rtl_dir, module))
        if strangers:
            raise ReportError(f"{glue} boxes {strangers[0]}, which {module} does not instantiate")
        missing += [f"{part} (part of {module})" for part in parts if part not in units]
    return missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--top", required=True)
    args = parser.parse_args()
    units = args.units.split()

    header = (f"{'unit':<17} {'cells':>7} {'clock ps':>8} {'setup WC ps':>11} "
              f"{'setup BC ps':>11} {'hold WC ps':>10} {'hold BC ps':>10} {'core um2':>9} "
              f"{'util %':>6} {'macros':>6} {'unrouted':>8} {'DRC':>4} {'antenna':>7}  result")
    lines = [header]
    failed = False
    for unit in units:
        try:
            figures = summarize(args.out, unit)
        except ReportError as error:
            lines.append(f"{unit:<17} FAIL: {error}")
            failed = True
            continue
        found = violations(figures)
        failed |= bool(found)
        result = "FAIL: " + ", ".join(found) if found else "pass"
        lines.append(
            f"{unit:<17} {figures['cells']:>7} {figures['clock_period_ps']:>8.0f} "
            f"{figures['setup_slack_wc']:>11.1f} {figures['setup_slack_bc']:>11.1f} "
            f"{figures['hold_slack_wc']:>10.1f} {figures['hold_slack_bc']:>10.1f} "
            f"{figures['core_area_um2']:>9.1f} {figures['utilization_percent']:>6.1f} "
            f"{figures['macro_count']:>6} {figures['unrouted_nets']:>8} "
            f"{figures['drc_violations']:>4} {figures['antenna_violations']:>7}  {result}")

    try:
        missing = uncovered(args.out, args.rtl, args.top, units)
        coverage = f"FAIL: not laid out: {', '.join(missing)}" if missing else "pass"
    except ReportError as error:
        missing = True
        coverage = f"FAIL: {error}"
    failed |= bool(missing)
    lines.append(f"units of {args.top}: {coverage}")

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as summary:
        summary.write(text)
    sys.stdout.write(text)
    return 2 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
