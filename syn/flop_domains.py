#!/usr/bin/env python3
"""Flop bits per clock domain of the synthesized quad."""
import argparse
import hashlib
import os
import re
import sys
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DESIGN_LIST = ROOT / "rtl" / "mgo_ofdmrx.f"
TOP = "mgo_ofdmrx"
RECEIVER = "mgo_rx_core"
CELL_LIB = "ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
GATE_CELL_SUFFIX = ".u_cell"
MACRO_SUFFIX = re.compile(r"\.g_large\.g_\w+\.u_macro$|\.g_64x32\.g_slice\[\d+\]\.u_macro$")
MACRO_SIZE = re.compile(r"^RM_IHPSG13_[12]P_(\d+)x(\d+)_")
DEFAULT_OUT = ROOT / "dv" / "unit" / "listen_power" / "domains.txt"


def fail(reason):
    print(f"ERROR: {reason}")
    sys.exit(1)


def rtl_digest():
    """SHA-256 over the design file list and every file it names, in list order."""
    digest = hashlib.sha256(DESIGN_LIST.read_bytes())
    for name in DESIGN_LIST.read_text().split():
        digest.update((ROOT / name).read_bytes())
    return digest.hexdigest()


def liberty_cells(path):
    """Names of the flop, latch and clock gate cells of a Liberty file."""
    text = path.read_text()
    flops, latches, gates = set(), set(), set()
    for body in re.split(r"\n\s*cell\s*\(", text)[1:]:
        name = re.match(r'\s*"?(\w+)"?', body).group(1)
        if re.search(r"\bclock_gating_integrated_cell\s*:", body):
            gates.add(name)
        elif re.search(r"\bff\s*\(", body):
            flops.add(name)
        elif re.search(r"\blatch\s*\(", body):
            latches.add(name)
    if not flops or not gates:
        fail(f"no flop or clock gate cells found in {path}")
    return flops, latches, gates


def net_name(text):
    """Net of a one-bit connection, or None for a constant, a slice or a concatenation."""
    text = text.strip()
    match = re.fullmatch(r"\\(\S+)\s*(\[\d+\])?|([A-Za-z_][\w$]*)\s*(\[\d+\])?", text)
    if not match:
        return None
    if match.group(1):
        return match.group(1) + (match.group(2) or "")
    return match.group(3) + (match.group(4) or "")


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = set()
        self.flop_nets = Counter()
        self.gates = {}
        self.macros = []
        self.instances = []
        self.alias = {}

    def root(self, net):
        while net in self.alias:
            net = self.alias[net]
        return net


def read_netlist(path, modules):
    """Read the statements of a Yosys gate-level netlist into modules."""
    text = path.read_text()
    for match in re.finditer(r"^module\s+(\\\S+|\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
        name = match.group(1).lstrip("\\")
        module = Module(name)
        body = match.group(3)
        for port in re.finditer(r"^\s*(?:input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;", body,
                                re.M):
            base = port.group(3).lstrip("\\")
            if port.group(1) is None:
                module.ports.add(base)
            else:
                high, low = int(port.group(1)), int(port.group(2))
                for bit in range(min(low, high), max(low, high) + 1):
                    module.ports.add(f"{base}[{bit}]")
        for assign in re.finditer(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", body, re.M):
            left, right = net_name(assign.group(1)), net_name(assign.group(2))
            if left and right:
                module.alias[left] = right
        for cell in re.finditer(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", body, re.M | re.S):
            kind = cell.group(1).lstrip("\\")
            if kind in ("input", "output", "inout", "wire", "assign", "reg"):
                continue
            pins = {pin.group(1): pin.group(2)
                    for pin in re.finditer(r"\.(\w+)\((.*?)\)\s*(?:,|$)", cell.group(3), re.S)}
            module.instances.append((cell.group(2).lstrip("\\"), kind, pins))
        modules[name] = module


def summarize(name, modules, cells, memo):
    """Flop bits per clock source of one module and everything below it.

    A source is ("port", net) for a clock that enters through a port, or ("gate", path) for the
    output of a clock gate inside. Macros are listed with their path and clock source.
    """
    if name in memo:
        return memo[name]
    flops, latches, gates = cells
    module = modules[name]
    gclk = {}
    for inst, kind, pins in module.instances:
        if kind in gates:
            net = net_name(pins.get("GCLK", ""))
            if net is None:
                fail(f"clock gate {inst} in {name} has no single output net")
            gclk[module.root(net)] = inst

    def source(net, what):
        net = module.root(net)
        if net in gclk:
            return ("gate", gclk[net])
        if net in module.ports:
            return ("port", net)
        fail(f"{what} in {name} is clocked by net {net}, which is neither a port nor a clock gate output")

    bits = Counter()
    macros = []
    for inst, kind, pins in module.instances:
        if kind in flops:
            net = net_name(pins.get("CLK", ""))
            if net is None:
                fail(f"flop {inst} in {name} has no clock net")
            bits[source(net, f"flop {inst}")] += 1
        elif kind in latches:
            fail(f"latch {inst} of type {kind} in {name}")
        elif kind.startswith("RM_IHPSG13_"):
            net = net_name(pins.get("A_CLK", ""))
            if net is None:
                fail(f"macro {inst} in {name} has no clock net")
            macros.append((inst, kind, source(net, f"macro {inst}")))
        elif kind in modules:
            below, below_macros = summarize(kind, modules, cells, memo)

            # Carry a clock source of the instance up to this module
            def lift(clock):
                where, key = clock
                if where == "gate":
                    return ("gate", f"{inst}.{key}")
                port, _, bit = key.partition("[")
                connection = pins.get(port)
                net = net_name(connection) if connection is not None else None
                if net is None or bit:
                    fail(f"clock port {key} of {inst} in {name} is not connected to a single net")
                return source(net, f"instance {inst}")

            for clock, count in below.items():
                bits[lift(clock)] += count
            for path, macro, clock in below_macros:
                macros.append((f"{inst}.{path}", macro, lift(clock)))
        elif kind in gates:
            continue
        elif not kind.startswith("sg13g2_"):
            fail(f"cell {inst} in {name} has unknown type {kind}")
    memo[name] = (bits, macros)
    return memo[name]


def free_by_instance(name, modules, cells, memo, clock="clk"):
    """Flop bits of each instance of a module that its clock port reaches without a clock gate."""
    module = modules[name]
    free = Counter()
    for inst, kind, pins in module.instances:
        if kind in cells[0] and module.root(net_name(pins.get("CLK", "")) or "") == clock:
            free["(own flops)"] += 1
        elif kind in modules:
            for (where, key), count in memo[kind][0].items():
                if where != "port":
                    continue
                port, _, _ = key.partition("[")
                connection = pins.get(port)
                net = net_name(connection) if connection is not None else None
                if net is not None and module.root(net) == clock:
                    free[inst] += count
    return free


def count_domains(netlists, cell_lib):
    modules = {}
    for path in netlists:
        print(f"netlist: reading {path}", flush=True)
        read_netlist(path, modules)
    for name in (TOP, RECEIVER):
        if name not in modules:
            fail(f"module {name} is in none of the netlists")
    cells = liberty_cells(cell_lib)
    memo = {}
    bits, macros = summarize(TOP, modules, cells, memo)

    # Name domains after the clock gate instances of the RTL
    domains = Counter()
    for (where, key), count in bits.items():
        if where == "port":
            if key != "clk":
                fail(f"{count} flops are clocked by top-level port {key}")
            domains["free"] += count
        elif not key.endswith(GATE_CELL_SUFFIX):
            fail(f"clock gate cell {key} is not the {GATE_CELL_SUFFIX} of a clock gate wrapper")
        else:
            domains[key[:-len(GATE_CELL_SUFFIX)]] += count
    srams = []
    for path, kind, clock in macros:
        size = MACRO_SIZE.match(kind)
        if not MACRO_SUFFIX.search(path) or not size:
            fail(f"macro {path} of type {kind} is not behind an SRAM wrapper")
        if clock[0] == "port" and clock[1] != "clk":
            fail(f"macro {path} is clocked by top-level port {clock[1]}")
        srams.append((MACRO_SUFFIX.sub("", path), int(size.group(1)), int(size.group(2))))

    # Break the free-running domain down by receiver unit
    free = Counter()
    for inst, count in free_by_instance(TOP, modules, cells, memo).items():
        kind = next((kind for name, kind, _ in modules[TOP].instances if name == inst), None)
        if kind != RECEIVER:
            free[f"{TOP} {inst}"] += count
    receivers = sum(1 for _, kind, _ in modules[TOP].instances if kind == RECEIVER)
    for inst, count in free_by_instance(RECEIVER, modules, cells, memo).items():
        free[f"{RECEIVER} {inst}"] += count * receivers
    if sum(free.values()) != domains["free"]:
        fail(f"free-running flops by unit add up to {sum(free.values())}, not {domains['free']}")
    return domains, srams, free


def write_table(path, source, digest, domains, srams, free):
    lines = [f"# Generated by syn/flop_domains.py (make listen-domains) from the netlist in {source}. Do not edit.",
             f"# RTL sha256 {digest}",
             "# FLOPS <domain> <bits>, where the domain is free or a clock gate instance of mgo_ofdmrx",
             "# SRAM <wrapper instance> <words> <bits per word>",
             "# Free-running flop bits by module and instance, summed over the receivers:"]
    for name in sorted(free):
        lines.append(f"#   {name} {free[name]}")
    for name in sorted(domains, key=lambda n: (n != "free", n)):
        lines.append(f"FLOPS {name} {domains[name]}")
    for name, words, width in sorted(srams):
        lines.append(f"SRAM {name} {words} {width}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synth_dir", type=Path, nargs="?", default=ROOT / "build" / "synth" / TOP,
                        help="output folder of make synth for the quad")
    parser.add_argument("--out", type=Path, default=DEFAULT_OUT, help="table to write")
    parser.add_argument("--pdk-root", type=Path, help="PDK root, else $PDK_ROOT")
    parser.add_argument("--digest", action="store_true", help="print the RTL digest and stop")
    args = parser.parse_args()
    if args.digest:
        print(rtl_digest())
        return

    pdk = args.pdk_root or (Path(os.environ["PDK_ROOT"]) if "PDK_ROOT" in os.environ else None)
    if pdk is None or not (pdk / CELL_LIB).exists():
        fail("PDK_ROOT does not point at the IHP SG13G2 PDK")
    synth_dir = args.synth_dir.resolve()
    netlists = [synth_dir / f"{TOP}.v", synth_dir / f"{RECEIVER}.v"]
    stamp = synth_dir / "rtl.sha256"
    missing = [str(p) for p in netlists + [stamp] if not p.exists()]
    if missing:
        fail(f"missing {', '.join(missing)}; run make synth first")
    digest = stamp.read_text().split()[0]

    domains, srams, free = count_domains(netlists, pdk / CELL_LIB)
    source = synth_dir.relative_to(ROOT) if synth_dir.is_relative_to(ROOT) else synth_dir
    write_table(args.out, source, digest, domains, srams, free)
    total = sum(domains.values())
    print(f"flops: {total} bits, {domains['free']} on the free-running clock, "
          f"{total - domains['free']} behind {len(domains) - 1} gates")
    for name in sorted(free):
        print(f"free-running: {name} {free[name]} bits")
    print(f"macros: {len(srams)}, {sum(w * b for _, w, b in srams)} bits")
    if digest != rtl_digest():
        print("WARNING: the netlist was synthesized from RTL that differs from the current files")
    print(f"table: {args.out}")


if __name__ == "__main__":
    main()
