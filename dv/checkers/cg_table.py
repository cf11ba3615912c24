#!/usr/bin/env python3
"""Clock-gate table of one build, read from its synthesized netlist.

Writes the include file that kp_cg_monitor.sv reads: every clock gate of the
build with the register bits it clocks and the gate whose clock it takes, the
register bits on the free-running clock, and a digest of the build's RTL
sources, which the power tests compare with the sources they compile.

    python3 dv/checkers/cg_table.py --build kp1 build/synth/kp1/netlist.v \
        -o dv/checkers/kp_cg_table_kp1.svh
    python3 dv/checkers/cg_table.py --digest rtl/kp1.f
"""

import argparse
import hashlib
import pathlib
import re
import sys
from collections import Counter

ROOT = pathlib.Path(__file__).resolve().parents[2]
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)

GATE_CELL = re.compile(r"^ICGx\d+\w*_ASAP7_75t_[RLS]$")
REGISTER_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)\w*_ASAP7_75t_[RLS]$")
BUFFER_CELL = re.compile(r"^BUFx\w+_ASAP7_75t_[RLS]$")
INVERTER_CELL = re.compile(r"^INVx\w+_ASAP7_75t_[RLS]$")
MACRO_CELL = re.compile(r"^(fakeram|fakeregfile)\w*$")
LOGIC_CELL = re.compile(r"^[A-Z][A-Za-z0-9]*x\w*_ASAP7_75t_[RLS]$")

GATE_SUFFIX = ".u_icg"
RX_GATE = re.compile(r"^u_(?:ingress|parser|icrc)\.(?:u_\w+\.)?g_(?:port|ctx)\[(\d+)\]\.")
PFC_GATE = re.compile(r"^u_pfc\.g_port\[(\d+)\]\.")
CLOCK_PORT = "clk"
FREE = "free"

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)(?:\s*\[\d+\])?"
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*;\s*$", re.S)
PIN = re.compile(r"\.(\w+)\s*\(\s*(" + NAME + r")?\s*\)")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|assign|module|endmodule)\b")


class NetlistError(Exception):
    pass


def net_key(text):
    """One spelling for a net: escaped names lose the backslash and blank."""
    text = text.strip()
    if text.startswith("\\"):
        text = text[1:]
    return re.sub(r"\s+", "", text)


def read_cells(path):
    """Cells of a flat netlist as (type, name, {pin: net}); nets of single bits only."""
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    modules = re.findall(r"^\s*module\s+(\S+?)\s*\(", text, flags=re.M)
    if len(modules) != 1:
        raise NetlistError(f"{path}: expected one flat module, found {len(modules)}")
    body = text.split(";", 1)[1]
    cells = []
    for statement in body.split(";"):
        statement = statement.strip()
        if not statement or statement == "endmodule":
            continue
        if statement.startswith("endmodule"):
            statement = statement[len("endmodule"):].strip()
            if not statement:
                continue
        if DECLARATION.match(statement):
            if statement.startswith("assign"):
                raise NetlistError(f"{path}: an assign statement is not handled: {statement[:80]}")
            continue
        match = INSTANCE.match(statement + ";")
        if not match:
            raise NetlistError(f"{path}: a statement is not parsed: {statement[:80]}")
        cell_type, name, pins_text = match.groups()
        pins = {}
        for pin, net in PIN.findall(pins_text):
            if net:
                pins[pin] = net_key(net)
        cells.append((cell_type, net_key(name), pins))
    return cells


def build_table(cells):
    drivers = {}
    gates = {}
    registers = []
    for cell_type, name, pins in cells:
        if GATE_CELL.match(cell_type):
            if not name.endswith(GATE_SUFFIX):
                raise NetlistError(f"gate cell {name} is not inside the clock-gate wrapper")
            gates[name] = pins
            drivers[pins["GCLK"]] = ("gate", name)
        elif REGISTER_CELL.match(cell_type):
            if "CLK" not in pins:
                raise NetlistError(f"register {name} has no clock pin")
            registers.append((name, pins["CLK"]))
        elif BUFFER_CELL.match(cell_type) or INVERTER_CELL.match(cell_type):
            drivers[pins["Y"]] = ("buffer", pins["A"])
        elif MACRO_CELL.match(cell_type):
            continue
        elif not LOGIC_CELL.match(cell_type):
            raise NetlistError(f"cell {name} of type {cell_type} is of no known kind")

    def source(net, what):
        seen = set()
        while True:
            if net == CLOCK_PORT:
                return FREE
            if net in seen or net not in drivers:
                raise NetlistError(f"the clock of {what} does not come from {CLOCK_PORT} or a gate")
            seen.add(net)
            kind, value = drivers[net]
            if kind == "gate":
                return value
            net = value

    parent = {name: source(pins["CLK"], name) for name, pins in gates.items()}
    bits = Counter(source(clock, name) for name, clock in registers)
    for name in bits:
        if name != FREE and name not in gates:
            raise NetlistError(f"registers are clocked by {name}, which is not a gate")

    # parents ahead of their children
    depth = {}

    def level(name):
        if name == FREE:
            return 0
        if name not in depth:
            depth[name] = level(parent[name]) + 1
        return depth[name]

    order = sorted(gates, key=lambda name: (level(name), name))
    index = {name: position for position, name in enumerate(order)}
    rows = []
    for name in order:
        up = parent[name]
        rows.append((name[: -len(GATE_SUFFIX)], bits.get(name, 0), -1 if up == FREE else index[up]))
    return rows, bits.get(FREE, 0), len(registers)


def rtl_reference(path):
    """A hierarchical reference from kp_top; generate indices keep their brackets."""
    for part in path.split("."):
        if not re.fullmatch(r"[A-Za-z_]\w*(\[\d+\])*", part):
            raise NetlistError(f"gate path {path} is not a plain hierarchical name")
    return path


def rtl_digest(file_list):
    """Digest of the contents of a build's sources and of the files they include.

    The sources are read in the order of the list and the included files in
    the order of their names, so the digest does not depend on where the tree
    lies. It is 64 bits, enough to tell one tree from another.
    """
    sources = []
    folders = []
    for line in (ROOT / file_list).read_text().splitlines():
        line = line.strip()
        if line.startswith("+incdir+"):
            folders.append(ROOT / line[len("+incdir+"):])
        elif line.startswith(("+", "-")):
            raise NetlistError(f"{file_list}: the option {line} is not handled")
        elif line and not line.startswith("//"):
            sources.append(ROOT / line)
    included = {}
    pending = list(sources)
    while pending:
        text = pending.pop().read_text()
        for name in INCLUDE.findall(text):
            found = [folder / name for folder in folders if (folder / name).is_file()]
            if not found:
                raise NetlistError(f"{name}, included by a source of {file_list}, is in none of its folders")
            if name not in included:
                included[name] = found[0]
                pending.append(found[0])
    digest = hashlib.sha256()
    for path in sources + [included[name] for name in sorted(included)]:
        data = path.read_bytes()
        digest.update(len(data).to_bytes(8, "little") + data)
    return digest.hexdigest()[:16]


def write_table(rows, free_bits, register_count, build, source, out):
    gated = sum(row[1] for row in rows)
    if gated + free_bits != register_count:
        raise NetlistError("the register bits do not add up")
    lines = [
        f"// Generated by dv/checkers/cg_table.py from the {build} netlist ({source}); do not edit.",
        "// Regenerate it with make cg-tables after every change of the RTL.",
        f"// {len(rows)} gates, {gated} gated register bits, {free_bits} on the free-running clock",
        "",
        f"localparam logic [63:0] CG_RTL_DIGEST = 64'h{rtl_digest(f'rtl/{build}.f')};",
        f"localparam int CG_GATES = {len(rows)};",
        f"localparam longint CG_FREE_BITS = {free_bits};",
        f"localparam longint CG_TOTAL_BITS = {register_count};",
        "",
    ]
    lines.append("localparam int CG_BITS[CG_GATES] = '{")
    lines += [f"    {bits}{',' if n < len(rows) - 1 else ''}  // {path}" for n, (path, bits, _) in enumerate(rows)]
    lines.append("};")
    lines.append("")
    lines.append("localparam int CG_PARENT[CG_GATES] = '{")
    lines += [f"    {up}{',' if n < len(rows) - 1 else ''}" for n, (_, _, up) in enumerate(rows)]
    lines.append("};")
    lines.append("")
    ports = {}
    for pattern in (RX_GATE, PFC_GATE):
        for n, (path, _, _) in enumerate(rows):
            match = pattern.match(path)
            if match:
                ports.setdefault(pattern, {}).setdefault(int(match.group(1)), 0)
                ports[pattern][int(match.group(1))] |= 1 << n
    port_count = len(ports.get(RX_GATE, {}))
    for pattern, name in ((RX_GATE, "CG_RX_MASK"), (PFC_GATE, "CG_PFC_MASK")):
        masks = ports.get(pattern, {})
        if sorted(masks) != list(range(port_count)) or port_count == 0:
            raise NetlistError(f"the {name} gates do not cover ports 0 to {port_count - 1}")
    lines.append(f"localparam int CG_PORTS = {port_count};")
    lines.append("")
    digits = (len(rows) + 3) // 4
    for pattern, name in ((RX_GATE, "CG_RX_MASK"), (PFC_GATE, "CG_PFC_MASK")):
        lines.append(f"localparam logic [CG_GATES-1:0] {name}[CG_PORTS] = '{{")
        masks = ports[pattern]
        lines += [f"    {len(rows)}'h{masks[port]:0{digits}x}{',' if port < port_count - 1 else ''}"
                  for port in range(port_count)]
        lines.append("};")
        lines.append("")
    lines.append("logic [CG_GATES-1:0] cg_enable;")
    lines.append("")
    for n, (path, _, _) in enumerate(rows):
        reference = rtl_reference(path)
        lines.append(f"assign cg_enable[{n}] = kp_top.{reference}.gate_en || kp_top.{reference}.test_en;")
    lines.append("")
    with open(out, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist", nargs="?")
    parser.add_argument("--build")
    parser.add_argument("-o", "--output")
    parser.add_argument("--digest", metavar="LIST", help="print the digest of the sources of a file list and stop")
    args = parser.parse_args()
    if args.digest:
        try:
            print(rtl_digest(args.digest))
        except (NetlistError, OSError) as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        return 0
    if not (args.netlist and args.build and args.output):
        parser.error("a netlist, --build and --output are needed")
    try:
        rows, free_bits, register_count = build_table(read_cells(args.netlist))
        source = f"build/synth/{args.build}/netlist.v"
        write_table(rows, free_bits, register_count, args.build, source, args.output)
    except (NetlistError, KeyError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    gated = sum(row[1] for row in rows)
    print(f"{args.build}: {len(rows)} gates, {gated} gated bits, {free_bits} free bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
