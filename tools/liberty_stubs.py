"""Write port-only Verilog modules for the cells of Liberty files.

The elaboration check reads the design as synthesis does, so the macros and
standard cells that the RTL instantiates must be declared. Their bodies are
not needed: an empty module is taken as a black box.
"""

import argparse
import gzip
import re
import sys

TOKEN = re.compile(r'"(?:\\.|[^"\\])*"|/\*.*?\*/|\\\n|[{}();:,]|[^\s{}();:,"]+', re.S)


def tokens(text):
    for match in TOKEN.finditer(text):
        token = match.group(0)
        if token.startswith("/*") or token == "\\\n":
            continue
        yield token.strip('"')


class Group:
    def __init__(self, kind, name):
        self.kind = kind
        self.name = name
        self.attributes = {}
        self.groups = []


def parse(text):
    root = Group("root", "")
    stack = [root]
    words = []
    stream = tokens(text)
    for token in stream:
        if token == "{":
            kind = words[0] if words else ""
            args = [word for word in words[1:] if word not in "(),"]
            group = Group(kind, args[0] if args else "")
            stack[-1].groups.append(group)
            stack.append(group)
            words = []
        elif token == "}":
            stack.pop()
            words = []
        elif token == ";":
            if len(words) >= 3 and words[1] == ":":
                stack[-1].attributes[words[0]] = " ".join(words[2:])
            words = []
        else:
            words.append(token)
    return root


def bus_range(library_types, bus_type):
    group = library_types.get(bus_type)
    if group is None:
        raise ValueError(f"bus type {bus_type} is not defined")
    width = int(group.attributes.get("bit_width", "1"))
    first = int(group.attributes.get("bit_from", str(width - 1)))
    last = int(group.attributes.get("bit_to", "0"))
    return f"[{first}:{last}]"


def stub(cell, library_types):
    ports = []
    for group in cell.groups:
        if group.kind not in ("pin", "bus"):
            continue
        direction = group.attributes.get("direction", "")
        if direction not in ("input", "output", "inout"):
            continue
        width = ""
        if group.kind == "bus":
            width = " " + bus_range(library_types, group.attributes.get("bus_type", ""))
        ports.append(f"    {direction} wire{width} {group.name}")
    if not ports:
        return None
    return f"module {cell.name} (\n" + ",\n".join(ports) + "\n);\nendmodule\n"


def read(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", errors="replace") as handle:
        return handle.read()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("liberty", nargs="+")
    arguments = parser.parse_args()

    written = set()
    modules = []
    for path in arguments.liberty:
        for library in parse(read(path)).groups:
            types = {group.name: group for group in library.groups if group.kind == "type"}
            for cell in library.groups:
                if cell.kind != "cell" or cell.name in written:
                    continue
                text = stub(cell, types)
                if text:
                    written.add(cell.name)
                    modules.append(text)
    if not modules:
        sys.exit("error: no cell with ports was found")
    with open(arguments.output, "w") as handle:
        handle.write("\n".join(modules))


if __name__ == "__main__":
    main()
