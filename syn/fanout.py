#!/usr/bin/env python3
"""Print the loads of the nets that leave chosen registers or input ports of a flat netlist.

The arguments are the netlist, a regular expression on register instance names and input port
names, and the number of rows to print. Loads are counted at the ends of the buffer and inverter
trees that hang on each net, and the widest net of each tree is printed beside them. A missing
netlist, a netlist without cells or a pattern that names nothing is a failure.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN"}
REPEATER = re.compile(r"(INV|BUF|CKINV|HB)")
CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
ASSIGN = re.compile(r"^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;", re.M)
INPUT = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)
KEYWORDS = {"module", "input", "output", "wire", "assign", "endmodule"}


def fail(message):
    print(f"fanout: {message}")
    sys.exit(1)


def read_netlist(path):
    if not path.is_file():
        fail(f"missing netlist {path}")
    text = path.read_text()
    cells = {}
    loads = defaultdict(list)
    for match in CELL.finditer(text):
        kind, name, body = match.groups()
        if kind in KEYWORDS:
            continue
        pins = [(pin, net.strip()) for pin, net in PIN.findall(body)]
        cells[name] = (kind, pins)
        for pin, net in pins:
            if pin not in OUTPUT_PINS:
                loads[net].append(name)
    if not cells:
        fail(f"no cells in {path}")
    aliases = defaultdict(list)
    for target, source in ASSIGN.findall(text):
        aliases[source].append(target)
    inputs = []
    for high, low, name in INPUT.findall(text):
        if high:
            inputs += [f"{name}[{bit}]" for bit in range(int(low), int(high) + 1)]
        else:
            inputs.append(name)
    return cells, loads, aliases, inputs


def tree(net, cells, loads, aliases, seen):
    """End loads and widest net of the repeater tree rooted at net."""
    nets = [net] + aliases.get(net, [])
    direct = sum(len(loads[name]) for name in nets)
    ends, widest = 0, direct
    for name in nets:
        for cell in loads[name]:
            kind, pins = cells[cell]
            if REPEATER.match(kind) and cell not in seen:
                seen.add(cell)
                output = next(net for pin, net in pins if pin in OUTPUT_PINS)
                sub_ends, sub_widest = tree(output, cells, loads, aliases, seen)
                ends += sub_ends
                widest = max(widest, sub_widest)
            else:
                ends += 1
    return ends, widest


def main():
    if len(sys.argv) != 4:
        fail("usage: fanout.py NETLIST PATTERN ROWS")
    cells, loads, aliases, inputs = read_netlist(Path(sys.argv[1]))
    pattern = re.compile(sys.argv[2])
    rows = []
    for name, (kind, pins) in cells.items():
        if pattern.search(name.lstrip("\\")):
            for pin, net in pins:
                if pin in OUTPUT_PINS:
                    rows.append((*tree(net, cells, loads, aliases, set()), name.lstrip("\\")))
    for name in inputs:
        if pattern.search(name):
            rows.append((*tree(name, cells, loads, aliases, set()), name))
    if not rows:
        fail(f"no register or input port matches {sys.argv[2]}")
    rows.sort(key=lambda row: (-row[0], row[2]))
    print(f"{len(rows)} nets, end loads, widest net")
    for ends, widest, name in rows[: int(sys.argv[3])]:
        print(f"{ends:6d} {widest:6d}  {name}")


if __name__ == "__main__":
    main()
