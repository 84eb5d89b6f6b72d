#!/usr/bin/env python3
"""Flop bits per clock domain of one receiver."""
import argparse
import json
import os
import subprocess
import sys
import time
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP = "mgo_rx_core"
GATE = "mgo_clock_gate"
SRAM_MIN_BITS = 4097
FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre",
}
FINE_FLOP_PREFIXES = ("$_DFF", "$_SDFF", "$_ALDFF")


def fail(reason):
    print(f"ERROR: {reason}")
    sys.exit(1)


def param(cell, name):
    return int(cell["parameters"][name], 2)


def run_yosys(out_dir):
    netlist = out_dir / "flops.json"
    log = out_dir / "flops.log"
    env = dict(os.environ, TMPDIR="/tmp")
    command = ["yosys", "-q", "-l", str(log), "-p", f"script syn/flops.ys; write_json {netlist}"]
    start = time.monotonic()
    print(f"yosys: syn/flops.ys, log {log}", flush=True)
    try:
        done = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    except FileNotFoundError:
        fail("yosys not found")
    if done.returncode != 0:
        fail(f"yosys exit code {done.returncode}, see {log}")
    print(f"yosys: done in {time.monotonic() - start:.0f} s", flush=True)
    return netlist


def count_domains(netlist):
    module = json.loads(netlist.read_text())["modules"].get(TOP)
    if module is None:
        fail(f"no module {TOP} in {netlist}")
    cells = module["cells"]
    clk = module["ports"]["clk"]["bits"]

    # Name each clock net by its source
    sources = {clk[0]: "free"}
    for name, cell in cells.items():
        if cell["type"] == GATE:
            sources[cell["connections"]["gclk"][0]] = name
    gates = {name for name, cell in cells.items() if cell["type"] == GATE}

    # Sum flop bits per clock net
    bits = Counter({name: 0 for name in gates})
    bits["free"] = 0
    memories = []
    for name, cell in cells.items():
        kind = cell["type"]
        if kind in FLOP_TYPES or kind.startswith(FINE_FLOP_PREFIXES):
            pins = cell["connections"]
            net = pins["CLK"][0] if "CLK" in pins else pins["C"][0]
            if net not in sources:
                fail(f"flop {name} is clocked by net {net}, which is neither clk nor a gate output")
            bits[sources[net]] += len(pins["Q"])
        elif "LATCH" in kind.upper():
            fail(f"latch {name} of type {kind} outside the clock gates")
        elif kind in ("$mem_v2", "$mem"):
            size = param(cell, "SIZE") * param(cell, "WIDTH")
            if size < SRAM_MIN_BITS:
                fail(f"memory {name} of {size} bits is left unmapped")
            memories.append((name, param(cell, "SIZE"), param(cell, "WIDTH")))
    return bits, memories


def write_table(path, bits, memories):
    lines = ["# Flop bits per clock domain of one mgo_rx_core, from syn/flops.ys",
             "# FLOPS <domain> <bits>, where the domain is free or a clock gate instance",
             "# SRAM <instance> <words> <bits per word>"]
    for name in sorted(bits, key=lambda n: (n != "free", n)):
        lines.append(f"FLOPS {name} {bits[name]}")
    for name, words, width in sorted(memories):
        lines.append(f"SRAM {name} {words} {width}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir", type=Path, help="folder for the netlist, log and domains.txt")
    args = parser.parse_args()
    out_dir = args.out_dir.resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    netlist = run_yosys(out_dir)
    bits, memories = count_domains(netlist)
    table = out_dir / "domains.txt"
    write_table(table, bits, memories)

    total = sum(bits.values())
    gated = total - bits["free"]
    print(f"flops: {total} bits, {bits['free']} on the free-running clock, "
          f"{gated} behind {len(bits) - 1} gates")
    print(f"memories: {len(memories)}, {sum(w * b for _, w, b in memories)} bits, not counted as flops")
    print(f"table: {table}")


if __name__ == "__main__":
    main()
