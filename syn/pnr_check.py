#!/usr/bin/env python3
"""Pass or fail one layout from the flow's reports."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK_PORT = "clk"

FIGURE_SECTIONS = {
    "cells": ("standard_cells", "macros", "physical_cells"),
    "area": ("standard_cell_area", "macro_area", "core_area", "die_width", "die_height"),
    "timing WC": (
        "setup_worst_slack",
        "setup_total_negative_slack",
        "hold_worst_slack",
        "hold_total_negative_slack",
    ),
    "timing BC": (
        "setup_worst_slack",
        "setup_total_negative_slack",
        "hold_worst_slack",
        "hold_total_negative_slack",
    ),
    "routing": ("signal_nets", "unrouted_nets"),
}

EXCEPTIONS = (
    "set_false_path",
    "set_multicycle_path",
    "set_max_delay",
    "set_min_delay",
    "set_disable_timing",
    "set_clock_groups",
    "set_case_analysis",
)

SDC_COMMANDS = {
    "current_design",
    "create_clock",
    "create_generated_clock",
    "set_input_delay",
    "set_output_delay",
    "set_propagated_clock",
    "set_clock_latency",
    "set_clock_uncertainty",
    "set_clock_transition",
    "set_max_transition",
    "set_max_capacitance",
    "set_max_fanout",
    "set_load",
    "set_driving_cell",
    "set_input_transition",
    "set_timing_derate",
    "set_units",
} | set(EXCEPTIONS)


class CheckError(Exception):
    pass


def read_text(path, what):
    if not path.is_file():
        raise CheckError(f"{what} is missing: {path}")
    return path.read_text(errors="replace")


def parse_figures(path):
    sections = {}
    current = None
    ended = False
    for number, line in enumerate(read_text(path, "figure report").splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if ended:
            raise CheckError(f"{path}:{number}: text after the end: {line!r}")
        if words[0] == "section" and len(words) >= 2:
            current = " ".join(words[1:])
            if current == "end":
                ended = True
                continue
            if current in sections:
                raise CheckError(f"{path}:{number}: section {current} is given twice")
            sections[current] = {}
            continue
        if current is None or len(words) != 2:
            raise CheckError(f"{path}:{number}: cannot parse {line!r}")
        try:
            sections[current][words[0]] = float(words[1])
        except ValueError as error:
            raise CheckError(f"{path}:{number}: cannot parse {line!r}") from error
    if not ended:
        raise CheckError(f"{path}: the report ends early, without its end line")
    for section, keys in FIGURE_SECTIONS.items():
        if section not in sections:
            raise CheckError(f"{path}: section {section} is missing")
        for key in keys:
            if key not in sections[section]:
                raise CheckError(f"{path}: {key} is missing from section {section}")
    return sections


DRC_TYPE = re.compile(r"^violation type:\s*(.+)$")
DRC_DETAIL = re.compile(r"^\s*(srcs:.*|bbox\s*=.*|comment:.*|\(.*\).*)$")


def count_drc(path):
    violations = 0
    for number, line in enumerate(read_text(path, "router DRC report").splitlines(), 1):
        if not line.strip():
            continue
        if DRC_TYPE.match(line):
            violations += 1
        elif not DRC_DETAIL.match(line):
            raise CheckError(f"{path}:{number}: cannot parse {line!r}")
    return violations


ROUTE_VIOLATIONS = re.compile(r"Number of violations\s*=\s*(\d+)")


def route_log_violations(path):
    counts = ROUTE_VIOLATIONS.findall(read_text(path, "detailed route log"))
    if not counts:
        raise CheckError(f"{path}: no count of violations in the detailed route log")
    return int(counts[-1])


def sdc_commands(text):
    """Yields (line number, words) of each command, continuation lines joined."""
    pending = ""
    start = 0
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if not pending and (not stripped or stripped.startswith("#")):
            continue
        if not pending:
            start = number
        if stripped.endswith("\\"):
            pending += stripped[:-1] + " "
            continue
        pending += stripped
        yield start, pending
        pending = ""
    if pending:
        yield start, pending


PORT_PATTERN = re.compile(r"\[get_ports\s+(?:\{([^}]*)\}|(\S+?))\]")


def expand_ports(words_text, widths):
    ports = set()
    for braced, bare in PORT_PATTERN.findall(words_text):
        for name in (braced or bare).split():
            if name in widths:
                high, low = widths[name]
                if high is None:
                    ports.add(name)
                else:
                    ports.update(f"{name}[{bit}]" for bit in range(min(high, low), max(high, low) + 1))
            else:
                ports.add(name)
    return ports


def port_delays(path, widths):
    """Bits of the ports that have a minimum and a maximum delay."""
    text = read_text(path, "final SDC")
    has = {"min": set(), "max": set()}
    for number, command in sdc_commands(text):
        name = command.split()[0]
        if name == "set":
            # the flow carries timer settings in the SDC; only the recovery
            # checks being on is accepted
            if command.split()[1:] != ["sta_recovery_removal_checks_enabled", "1"]:
                raise CheckError(f"{path}:{number}: timer setting {command!r} is in force at sign-off")
            continue
        if name not in SDC_COMMANDS:
            raise CheckError(f"{path}:{number}: cannot parse {command!r}")
        if name not in ("set_input_delay", "set_output_delay"):
            continue
        words = command.split()
        sides = [side for side in ("min", "max") if f"-{side}" in words]
        if not sides:
            sides = ["min", "max"]
        ports = expand_ports(command, widths)
        if not ports:
            raise CheckError(f"{path}:{number}: no port in {command!r}")
        for side in sides:
            has[side].update(ports)
    return has


PORT_DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);")


def netlist_ports(path, top):
    widths = {}
    inside = False
    for line in read_text(path, "final netlist").splitlines():
        if not inside:
            inside = re.match(rf"^\s*module\s+{re.escape(top)}\b", line) is not None
            continue
        match = PORT_DECLARATION.match(line)
        if match:
            high = int(match.group(2)) if match.group(2) else None
            low = int(match.group(3)) if match.group(3) else None
            for name in match.group(4).split(","):
                widths[name.strip().lstrip("\\")] = (high, low)
        elif re.match(r"^\s*(wire|endmodule)\b", line) and widths:
            break
    if not widths:
        raise CheckError(f"{path}: no port of {top} found")
    return widths


def port_bits(widths):
    bits = set()
    for name, (high, low) in widths.items():
        if high is None:
            bits.add(name)
        else:
            bits.update(f"{name}[{bit}]" for bit in range(min(high, low), max(high, low) + 1))
    return bits


def unexplained_exceptions(path):
    """Timing exceptions of the constraints file without a comment above or beside them."""
    lines = read_text(path, "constraints file").splitlines()
    missing = []
    for index, line in enumerate(lines):
        words = line.split()
        if not words or words[0] not in EXCEPTIONS:
            continue
        if "#" in line:
            continue
        above = index - 1
        while above >= 0 and lines[above].strip() and not lines[above].lstrip().startswith("#"):
            above -= 1
        if above < 0 or not lines[above].lstrip().startswith("#"):
            missing.append(f"{path}:{index + 1}: {line.strip()}")
    return missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--work", required=True, type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--sdc", required=True, type=Path, help="the constraints file")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--top", default="kp_top")
    parser.add_argument("-o", "--output", type=Path)
    args = parser.parse_args()

    tail = Path(args.platform) / args.build / args.variant
    results = args.work / "results" / tail
    reports = args.work / "reports" / tail
    logs = args.work / "logs" / tail

    lines = [f"layout {args.build}"]
    failures = []

    def check(name, passed, text):
        lines.append(f"{'PASS' if passed else 'FAIL'}  {name:<24} {text}")
        if not passed:
            failures.append(name)

    try:
        status_file = args.work / "flow.rc"
        status = read_text(status_file, "flow exit status").strip()
        if status == "124":
            check("flow", False, "timed out")
        else:
            check("flow", status == "0", f"exit status {status}")

        figures = parse_figures(reports / "6_layout_figures.rpt")
        cells = figures["cells"]
        area = figures["area"]
        standard = cells["standard_cells"]
        used = area["standard_cell_area"] + area["macro_area"]
        lines.append(f"figure  cells {standard:.0f} standard, {cells['macros']:.0f} macros")
        lines.append(
            f"figure  area {used:.0f} um2 of cells in a core of {area['core_area']:.0f} um2"
            f" ({area['die_width']:.1f} x {area['die_height']:.1f} um die),"
            f" utilisation {100.0 * used / area['core_area']:.1f}%"
        )
        for corner in CORNERS:
            timing = figures[f"timing {corner}"]
            lines.append(
                f"figure  {corner} setup WNS {timing['setup_worst_slack']:.1f} ps"
                f" TNS {timing['setup_total_negative_slack']:.1f} ps,"
                f" hold WNS {timing['hold_worst_slack']:.1f} ps"
                f" TNS {timing['hold_total_negative_slack']:.1f} ps"
            )
            check(f"setup {corner}", timing["setup_worst_slack"] >= 0.0,
                  f"worst slack {timing['setup_worst_slack']:.1f} ps")
            check(f"hold {corner}", timing["hold_worst_slack"] >= 0.0,
                  f"worst slack {timing['hold_worst_slack']:.1f} ps")

        routing = figures["routing"]
        check("unrouted nets", routing["unrouted_nets"] == 0,
              f"{routing['unrouted_nets']:.0f} of {routing['signal_nets']:.0f} signal nets")

        drc = count_drc(reports / "5_route_drc.rpt")
        logged = route_log_violations(logs / "5_2_route.log")
        check("router DRC", drc == 0 and logged == 0,
              f"{drc} in the report, {logged} in the router's last count")

        widths = netlist_ports(results / "6_final.v", args.top)
        bits = port_bits(widths) - {CLOCK_PORT}
        delays = port_delays(results / "6_final.sdc", widths)
        no_min = sorted(bits - delays["min"])
        no_max = sorted(bits - delays["max"])
        check("port delays", not no_min and not no_max,
              f"{len(bits)} port bits, {len(no_min)} without a minimum, {len(no_max)} without a maximum"
              + (f" (first: {(no_min + no_max)[0]})" if no_min or no_max else ""))

        missing = unexplained_exceptions(args.sdc)
        check("exception reasons", not missing,
              "every timing exception has a reason" if not missing else f"no reason for {missing[0]}")
    except CheckError as error:
        check("reports", False, str(error))

    lines.append(f"layout {args.build} {'failed' if failures else 'passed'}")
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.output:
        args.output.write_text(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
