#!/usr/bin/env python3
"""Trace an unknown net of the netlist back to the sequential cells that make it unknown."""

import argparse
import re
import sys
from collections import Counter, deque

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OUTPUT_PINS = {"X", "Y", "Q", "Q_N", "GCLK", "L_HI", "L_LO"}
STATE_CELLS = re.compile(r"^sg13g2_(s?df|dl[hl]|lgcp)")


def nets_of(expression):
    """Split a connection into single-bit net names."""
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression.strip("{} ")
        return [part.strip().replace(" ", "") for part in expression.split(" , ")]
    return [expression.replace(" ", "")]


def read_netlist(path):
    """Map every net to its driving cell and every cell to its type and input nets."""
    driver, cells = {}, {}
    name = None
    with open(path) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match:
                name = match.group(2).rstrip()
                cells[name] = (match.group(1), [])
                continue
            if name is None:
                continue
            match = PIN.match(line)
            if match:
                pin, expression = match.groups()
                kind = cells[name][0]
                if pin in OUTPUT_PINS or pin.startswith("A_DOUT") or (kind.startswith("RM_") and pin == "A_DOUT"):
                    for net in nets_of(expression):
                        driver[net] = (name, pin)
                else:
                    cells[name][1].extend((pin, net) for net in nets_of(expression))
            elif line.strip() == ");":
                name = None
    return driver, cells


def read_vcd(path):
    """Return the value changes of every dumped bit, keyed by net name."""
    codes, changes = {}, {}
    scope_depth = 0
    now = 0
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope_depth += 1
            elif words[0] == "$upscope":
                scope_depth -= 1
            elif words[0] == "$var" and scope_depth == 2:
                width, code, reference = int(words[2]), words[3], " ".join(words[4:-1])
                base, _, index = reference.partition(" [")
                base = base.replace(" ", "")
                if width == 1:
                    codes.setdefault(code, []).append([base + (f"[{index}" if index else "")])
                else:
                    high, low = (int(x) for x in index.rstrip("]").split(":"))
                    step = 1 if high >= low else -1
                    codes.setdefault(code, []).append([f"{base}[{bit}]" for bit in range(high, low - step, -step)])
            elif line.startswith("#"):
                now = int(line[1:])
            elif line[0] in "01xzXZ" and len(words) == 1:
                for names in codes.get(line[1:].strip(), []):
                    changes.setdefault(names[0], []).append((now, line[0].lower()))
            elif line[0] in "bB":
                bits, code = words[0][1:], words[1]
                for names in codes.get(code, []):
                    padded = bits.rjust(len(names), "0" if bits[0] in "01" else bits[0])
                    for net, bit in zip(names, padded):
                        changes.setdefault(net, []).append((now, bit.lower()))
    return changes


def value_at(changes, net, time):
    """Value of a net at a time, x when it was not dumped."""
    result = "x"
    for when, bit in changes.get(net, []):
        if when > time:
            break
        result = bit
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("vcd", help="dump of the netlist's top-level nets (tb_gls +dump_from=<cycle>)")
    parser.add_argument("time", type=int, help="VCD time in ps at which to trace")
    parser.add_argument("nets", nargs="+", help="unknown nets to trace, as named in the netlist")
    parser.add_argument("--cycles", type=int, default=0, help="clock edges to follow back through flops")
    parser.add_argument("--period", type=int, default=10000, help="clock period in ps")
    parser.add_argument("--edge", type=int, default=5000, help="time of the first rising edge in ps")
    args = parser.parse_args()

    driver, cells = read_netlist(args.netlist)
    changes = read_vcd(args.vcd)
    print(f"xtrace: {len(cells)} cells, {len(changes)} dumped bits")

    # Walk back through cells whose output is unknown until a sequential cell or a macro,
    # then on through the D input of each flop at the edge before, for the cycles asked for
    frontier = [(net, args.time) for net in args.nets]
    for level in range(args.cycles + 1):
        roots, seen, next_frontier = Counter(), set(), []
        queue = deque(frontier)
        while queue:
            net, time = queue.popleft()
            if (net, time) in seen:
                continue
            seen.add((net, time))
            if value_at(changes, net, time) not in "xz":
                continue
            if net not in driver:
                roots[f"(undriven or port) {net}"] += 1
                continue
            cell, _ = driver[net]
            kind, inputs = cells[cell]
            if STATE_CELLS.match(kind) or kind.startswith("RM_"):
                roots[f"{kind} {cell}"] += 1
                edge = args.edge + ((time - args.edge) // args.period) * args.period
                for pin, source in inputs:
                    if pin in ("D", "GATE"):
                        next_frontier.append((source, edge - 1000))
                    elif pin == "CLK":
                        next_frontier.append((source, edge))
                continue
            for _, source in inputs:
                queue.append((source, time))
        print(f"xtrace: {len(roots)} unknown sequential cells or macros, {level} edges back:")
        for root in sorted(roots):
            print(f"  {root}")
        frontier = next_frontier
        if not frontier:
            break


if __name__ == "__main__":
    sys.exit(main())
