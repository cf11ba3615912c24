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
CLOCK_GATE_INSTANCE = "u_icg"


class ReportError(Exception):
    pass


def read_results(path):
    values = {}
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
        if match:
            values[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    return values


def read_estimate(path):
    for line in path.read_text().splitlines():
        match = ESTIMATE.search(line)
        if match:
            spare = match.group(6)
            return float(spare) if spare is not None else -float(match.group(7))
    raise ReportError(f"{path}: no FLOW-040 note")


def read_no_wires(path):
    """Worst slack with pin loads alone, past the asynchronous set and clear
    pins, whose reset tree is left to layout and counts here unbuffered."""
    for line in path.read_text().splitlines():
        match = ENDPOINT.match(line)
        if match and not re.search(r"/(SETN|RESETN)$", match.group(1)):
            return float(match.group(2))
    raise ReportError(f"{path}: no data endpoint")


def unit_of(pin):
    if "." in pin:
        return pin.split(".")[0]
    if "/" in pin:
        return "top"
    return "ports"


def read_endpoints(path):
    units = collections.OrderedDict()
    worst = []
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}: unread line: {line}")
        count += 1
        pin, slack = match.group(1), float(match.group(2))
        if len(worst) < 10:
            worst.append((slack, match.group(3) or "-", pin))
        unit = units.setdefault(unit_of(pin), {"endpoints": 0, "failing": 0, "worst": None, "tns": 0.0})
        unit["endpoints"] += 1
        if unit["worst"] is None or slack < unit["worst"]:
            unit["worst"] = slack
        if slack < 0:
            unit["failing"] += 1
            unit["tns"] += slack
    if count == 0:
        raise ReportError(f"{path}: no endpoint")
    return units, worst


def read_paths(path):
    paths = []
    current = None
    for line in path.read_text().splitlines():
        match = ENDPOINT.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None, "steps": []}
            paths.append(current)
            continue
        if current is None:
            continue
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = STEP.match(line)
        if match:
            current["steps"].append(
                {
                    "delay": float(match.group(1)),
                    "fanout": int(match.group(3)),
                    "instance": match.group(6),
                    "cell": match.group(9),
                    "net": match.group(10),
                }
            )
    for entry in paths:
        if entry["start"] is None:
            raise ReportError(f"{path}: no start point for {entry['end']}")
    return paths


def plain(name):
    """Register bits without the tag of their kind and clock pin, as the RTL names them."""
    name = re.sub(r"\$_[A-Z0-9_]*_", "", name)
    return re.sub(r"/(CLK|D|QN?)$", "", name)


def cell_kind(cell):
    return re.sub(r"_ASAP7_75t_[A-Z]+$", "", cell)


def describe(path):
    steps = path["steps"]
    launch = steps[0] if steps and "/" in path["start"] else None
    logic = steps[1:] if launch else steps
    kinds = collections.Counter(re.sub(r"x\w*$", "", cell_kind(step["cell"])) for step in logic)
    named = []
    for step in logic:
        net = step["net"]
        if not re.match(r"^_\d+_$", net) and net not in named:
            named.append(net)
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
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as handle:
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
    instance = re.compile(r"^\s*(\S+)\s+(\\\S+|\S+)\s+\($")
    with open(netlist) as handle:
        for line in handle:
            match = instance.match(line)
            if not match or match.group(1) not in latches:
                continue
            name = match.group(2).lstrip("\\")
            found[match.group(1)] += 1
            if name.split(".")[-1] != CLOCK_GATE_INSTANCE:
                stray.append(f"{match.group(1)} {name}")
    return found, stray


def summarize(run, latches, lines):
    name = run.name
    results = read_results(run / "results.txt")
    estimate = read_estimate(run / "log.txt")
    units, worst = read_endpoints(run / "endpoints.txt")
    no_wires = read_no_wires(run / "endpoints_no_wires.txt")
    unit_dir = run / "units"
    if not unit_dir.is_dir():
        raise ReportError(f"{unit_dir}: missing")
    found, stray = check_latches(run / "netlist.v", latches)

    lines.append(f"== {name}")
    lines.append(
        f"cells {results['cells']}, registers {results['registers']}, area {float(results['area']):.1f} um2"
    )
    lines.append(
        f"netlist setup slack (ideal clock, fan-out wires, before repair): worst {float(results['worst slack']):.0f} ps, "
        f"total {float(results['total negative slack']):.0f} ps"
    )
    lines.append(f"netlist worst setup slack with pin loads alone, reset recovery aside: {no_wires:.0f} ps")
    lines.append(f"layout estimate of the worst setup slack: {estimate:.0f} ps")
    gates = ", ".join(f"{cell} {count}" for cell, count in sorted(found.items())) or "none"
    lines.append(f"latch and clock-gate cells: {gates}; outside the clock-gate wrapper: {len(stray)}")
    for entry in stray[:10]:
        lines.append(f"  latch outside the wrapper: {entry}")
    lines.append("")
    lines.append("ten worst endpoints")
    for slack, start, end in worst:
        lines.append(f"  {slack:>8.0f} ps  {unit_of(end):<12}  {plain(start)}  ->  {plain(end)}")
    lines.append("")
    lines.append(f"{'unit':<14} {'endpoints':>9} {'failing':>8} {'worst ps':>9} {'total ps':>11}")
    for unit, figures in sorted(units.items(), key=lambda item: item[1]["worst"]):
        lines.append(
            f"{unit:<14} {figures['endpoints']:>9} {figures['failing']:>8} {figures['worst']:>9.0f} {figures['tns']:>11.0f}"
        )
    lines.append("")
    for unit, figures in sorted(units.items(), key=lambda item: item[1]["worst"]):
        path_file = unit_dir / f"{unit}.txt"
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
    met = float(results["worst slack"]) >= 0 and estimate >= 0
    return met, not stray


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
    for run in args.runs:
        try:
            met, clean = summarize(Path(run), latches, lines)
        except (OSError, ReportError) as error:
            print(f"error: {error}", file=sys.stderr)
            verdicts[Path(run).name] = "not checked"
            status = 1
            continue
        verdicts[Path(run).name] = ("setup met" if met else "setup not met") + (
            "" if clean else ", latch outside the clock gate"
        )
        if not clean or not met:
            status = 1
    Path(args.output).write_text("\n".join(lines) + "\n")
    for name, verdict in verdicts.items():
        print(f"synth  {name}  {verdict}")
    return status


if __name__ == "__main__":
    sys.exit(main())
