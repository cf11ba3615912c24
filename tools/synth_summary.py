"""Summarize the synthesis reports of one or more runs.

Each run folder holds what tools/synth.tcl wrote: results.txt, endpoints.txt,
units/<unit>.txt, cells.txt, netlist.v and the log. The summary gives the
totals, the slack of each unit by the instance of the endpoint, and the worst
path of each unit with its depth and the logic it passes. A run whose reports
are missing or cannot be read fails, and so does a latch outside the
clock-gate wrapper. Setup counts as met only where both the layout estimate
and the static timing of the netlist meet the clock.
"""

import argparse
import collections
import gzip
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+)(?:, from (\S+))?$")
STARTPOINT = re.compile(r"^Startpoint (\S+), ")
STEP = re.compile(
    r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+[v^]\s+(\d+)\s+([\d.]+)\s+([\d.]+)\s+(\S+)/(\S+) -> (\S+) \((\S+)\) (\S+)$"
)
ESTIMATE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of (\d+) ps is "
    r"(met with (-?[\d.]+) ps to spare|missed by (-?[\d.]+) ps)"
)
RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")
CLOCK_GATE_INSTANCE = "u_icg"


class ReportError(Exception):
    pass


def read_results(path):
    pattern = re.compile(rf"^({'|'.join(RESULT_KEYS)}) (\S+)$")
    values = dict(match.groups() for match in map(pattern.match, path.read_text().splitlines()) if match)
    for key in RESULT_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    return values


def read_estimate(path):
    for match in filter(None, map(ESTIMATE.search, path.read_text().splitlines())):
        return float(match.group(6)) if match.group(6) is not None else -float(match.group(7))
    raise ReportError(f"{path}: no FLOW-040 note")


def read_no_wires(path):
    """Worst slack with pin loads alone, past the asynchronous set and clear
    pins, whose reset tree is left to layout and counts here unbuffered."""
    for match in filter(None, map(ENDPOINT.match, path.read_text().splitlines())):
        if not re.search(r"/(SETN|RESETN)$", match.group(1)):
            return float(match.group(2))
    raise ReportError(f"{path}: no data endpoint")


def unit_of(pin):
    return pin.split(".")[0] if "." in pin else "top" if "/" in pin else "ports"


def read_endpoints(path):
    units = {}
    worst = []
    for line in filter(str.strip, path.read_text().splitlines()):
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}: unread line: {line}")
        pin, slack = match.group(1), float(match.group(2))
        if len(worst) < 10:
            worst.append((slack, match.group(3) or "-", pin))
        unit = units.setdefault(unit_of(pin), {"endpoints": 0, "failing": 0, "worst": slack, "tns": 0.0})
        unit["endpoints"] += 1
        unit["worst"] = min(unit["worst"], slack)
        unit["failing"] += slack < 0
        unit["tns"] += min(slack, 0.0)
    if not units:
        raise ReportError(f"{path}: no endpoint")
    return units, worst


def read_paths(path):
    paths = []
    for line in path.read_text().splitlines():
        end, start, step = ENDPOINT.match(line), STARTPOINT.match(line), STEP.match(line)
        if end:
            paths.append({"end": end.group(1), "slack": float(end.group(2)), "start": None, "steps": []})
        elif paths and start:
            paths[-1]["start"] = start.group(1)
        elif paths and step:
            delay, fanout, instance, cell, net = step.group(1, 3, 6, 9, 10)
            paths[-1]["steps"].append(
                {"delay": float(delay), "fanout": int(fanout), "instance": instance, "cell": cell, "net": net}
            )
    for entry in paths:
        if entry["start"] is None:
            raise ReportError(f"{path}: no start point for {entry['end']}")
    return paths


def plain(name):
    """Register bits without the tag of their kind and clock pin, as the RTL names them."""
    return re.sub(r"/(CLK|D|QN?)$", "", re.sub(r"\$_[A-Z0-9_]*_", "", name))


def cell_kind(cell):
    return re.sub(r"_ASAP7_75t_[A-Z]+$", "", cell)


def describe(path):
    steps = path["steps"]
    logic = steps[1:] if steps and "/" in path["start"] else steps
    kinds = collections.Counter(re.sub(r"x\w*$", "", cell_kind(step["cell"])) for step in logic)
    named = list(dict.fromkeys(step["net"] for step in logic if not re.match(r"^_\d+_$", step["net"])))
    widest = max(logic, key=lambda step: step["fanout"], default=None)
    slowest = max(logic, key=lambda step: step["delay"], default=None)
    return {
        "depth": len(logic),
        "kinds": ", ".join(f"{kind} {count}" for kind, count in kinds.most_common(6)),
        "named": ", ".join(named[:8]),
        "widest": f"{widest['fanout']} ({cell_kind(widest['cell'])})" if widest else "-",
        "slowest": f"{slowest['delay']:.0f} ps ({cell_kind(slowest['cell'])}, fan-out {slowest['fanout']})"
        if slowest
        else "-",
    }


def latch_cells(libs):
    latches = set()
    for lib in libs:
        with (gzip.open if lib.endswith(".gz") else open)(lib, "rt") as handle:
            cell = None
            for line in handle:
                match = re.match(r"^\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                elif cell and re.match(r"^\s*(latch|clock_gating_integrated_cell)\b", line):
                    latches.add(cell)
    return latches


def check_latches(netlist, latches):
    found = collections.Counter()
    stray = []
    with open(netlist) as handle:
        for match in filter(None, map(re.compile(r"^\s*(\S+)\s+(\\\S+|\S+)\s+\($").match, handle)):
            if match.group(1) in latches:
                found[match.group(1)] += 1
                name = match.group(2).lstrip("\\")
                if name.split(".")[-1] != CLOCK_GATE_INSTANCE:
                    stray.append(f"{match.group(1)} {name}")
    return found, stray


def summarize(run, latches, lines):
    results = read_results(run / "results.txt")
    estimate = read_estimate(run / "log.txt")
    units, worst = read_endpoints(run / "endpoints.txt")
    no_wires = read_no_wires(run / "endpoints_no_wires.txt")
    if not (run / "units").is_dir():
        raise ReportError(f"{run / 'units'}: missing")
    found, stray = check_latches(run / "netlist.v", latches)
    gates = ", ".join(f"{cell} {count}" for cell, count in sorted(found.items())) or "none"

    lines += [
        f"== {run.name}",
        f"cells {results['cells']}, registers {results['registers']}, area {float(results['area']):.1f} um2",
        f"netlist setup slack (ideal clock, fan-out wires, before repair): worst {float(results['worst slack']):.0f} ps, "
        f"total {float(results['total negative slack']):.0f} ps",
        f"netlist worst setup slack with pin loads alone, reset recovery aside: {no_wires:.0f} ps",
        f"layout estimate of the worst setup slack: {estimate:.0f} ps",
        f"latch and clock-gate cells: {gates}; outside the clock-gate wrapper: {len(stray)}",
    ]
    lines += [f"  latch outside the wrapper: {entry}" for entry in stray[:10]]
    lines += ["", "ten worst endpoints"]
    lines += [f"  {slack:>8.0f} ps  {unit_of(end):<12}  {plain(start)}  ->  {plain(end)}" for slack, start, end in worst]
    lines += ["", f"{'unit':<14} {'endpoints':>9} {'failing':>8} {'worst ps':>9} {'total ps':>11}"]
    ranked = sorted(units.items(), key=lambda item: item[1]["worst"])
    for unit, figures in ranked:
        lines.append(
            f"{unit:<14} {figures['endpoints']:>9} {figures['failing']:>8} {figures['worst']:>9.0f} {figures['tns']:>11.0f}"
        )
    lines.append("")
    for unit, _ in ranked:
        path_file = run / "units" / f"{unit}.txt"
        if not path_file.is_file():
            raise ReportError(f"{path_file}: missing")
        paths = read_paths(path_file)
        if not paths:
            raise ReportError(f"{path_file}: no path")
        lines.append(f"-- {unit}: {len(paths)} worst paths")
        for index, path in enumerate(paths):
            facts = describe(path)
            lines.append(
                f"  {path['slack']:>8.0f} ps  depth {facts['depth']:>3}  {plain(path['start'])}  ->  {plain(path['end'])}"
            )
            if index == 0:
                lines.append(f"      cells: {facts['kinds']}")
                lines.append(f"      named nets: {facts['named'] or '-'}")
                lines.append(f"      widest fan-out: {facts['widest']}; slowest step: {facts['slowest']}")
        lines.append("")
    return float(results["worst slack"]) >= 0 and estimate >= 0, not stray


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", action="append", default=[], help="Liberty file, to find latch cells")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    latches = latch_cells(args.lib)
    if not latches:
        print("error: no latch or clock-gate cell found in the libraries", file=sys.stderr)
        return 1
    lines = []
    verdicts = {}
    status = 0
    for run in map(Path, args.runs):
        try:
            met, clean = summarize(run, latches, lines)
        except (OSError, ReportError) as error:
            print(f"error: {error}", file=sys.stderr)
            verdicts[run.name] = "not checked"
            status = 1
            continue
        verdicts[run.name] = ("setup met" if met else "setup not met") + ("" if clean else ", latch outside the clock gate")
        status |= not (met and clean)
    Path(args.output).write_text("\n".join(lines) + "\n")
    for name, verdict in verdicts.items():
        print(f"synth  {name}  {verdict}")
    return status


if __name__ == "__main__":
    sys.exit(main())
