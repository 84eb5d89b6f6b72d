#!/usr/bin/env python3
"""Listen power check."""
import fcntl
import os
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "syn"))
import flop_domains  # noqa: E402

LIMIT = 0.05
SRAM_MIN_BITS = 4097
PROBE_PREFIX = "tb_listen_power.u_dut."
PROBE_SUFFIX = ".u_power_probe"
SRAM_SUFFIX = ".g_large.mem_q"
SUMMARY_KEYS = ("CYCLES", "SAMPLES", "TAKES", "NOT_LISTEN")


def fail(reason):
    print(f"FAIL listen_power: {reason}")
    sys.exit(1)


def instance(path):
    if not path.startswith(PROBE_PREFIX) or not path.endswith(PROBE_SUFFIX):
        fail(f"probe path {path} outside the receiver")
    return path[len(PROBE_PREFIX):-len(PROBE_SUFFIX)]


def design_files():
    files = [ROOT / "syn" / "flops.ys", ROOT / "syn" / "flop_domains.py"]
    for line in (ROOT / "rtl" / "mgo_ofdmrx.f").read_text().split():
        files.append(ROOT / line)
    files.append(ROOT / "rtl" / "mgo_ofdmrx.f")
    missing = [str(f) for f in files if not f.exists()]
    if missing:
        fail(f"design files missing: {', '.join(missing)}")
    return files


def domains_table(cache_dir):
    """Synthesize once per design change and share the table between runs."""
    table = cache_dir / "domains" / "domains.txt"
    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table.parent / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(f.stat().st_mtime for f in design_files())
        if table.exists() and table.stat().st_mtime > newest:
            print(f"domains: {table} is newer than the design, reused")
        else:
            table.unlink(missing_ok=True)
            start = time.time()
            try:
                netlist = flop_domains.run_yosys(table.parent)
                bits, memories = flop_domains.count_domains(netlist)
            except SystemExit:
                fail(f"flop count failed, see {table.parent / 'flops.log'}")
            flop_domains.write_table(table, bits, memories)

            # Date the table from the start of synthesis, so that an edit made meanwhile is seen as newer
            os.utime(table, (start, start))
            print(f"domains: written to {table}")
    return table


def read_table(path):
    bits, srams = {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "FLOPS" and len(fields) == 3:
            bits[fields[1]] = int(fields[2])
        elif fields[0] == "SRAM" and len(fields) == 4:
            name = fields[1]
            if not name.endswith(SRAM_SUFFIX):
                fail(f"{path.name} line {number}: memory {name} outside the SRAM wrapper")
            srams[name[:-len(SRAM_SUFFIX)]] = int(fields[2]) * int(fields[3])
        else:
            fail(f"{path.name} line {number} not understood: {line}")
    if "free" not in bits:
        fail(f"{path.name} has no free-running domain")
    return bits, srams


def read_counts(path):
    pulses, srams, summary = {}, {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if fields and fields[0] == "GATE" and len(fields) == 3:
            pulses[instance(fields[1])] = int(fields[2])
        elif fields and fields[0] == "SRAM" and len(fields) == 5:
            srams[instance(fields[1])] = tuple(int(v) for v in fields[2:])
        elif fields and fields[0] in SUMMARY_KEYS and len(fields) == 2:
            summary[fields[0]] = int(fields[1])
        else:
            fail(f"{path.name} line {number} not understood: {line}")
    missing = [key for key in SUMMARY_KEYS if key not in summary]
    if missing:
        fail(f"{path.name} lacks {', '.join(missing)}")
    return pulses, srams, summary


def main():
    run_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    counts = run_dir / "listen_counts.txt"
    if not counts.exists():
        fail(f"no counts at {counts}")
    pulses, sram_counts, summary = read_counts(counts)
    bits, srams = read_table(domains_table(run_dir.resolve().parent))
    cycles = summary["CYCLES"]
    if cycles == 0:
        fail("no cycles measured")

    # Match probes to the netlist
    gates = set(bits) - {"free"}
    if set(pulses) != gates:
        only_sim = sorted(set(pulses) - gates)
        only_netlist = sorted(gates - set(pulses))
        fail(f"gates differ, simulation only {only_sim}, netlist only {only_netlist}")
    sram_probes = {name for name, (size, _, _) in sram_counts.items() if size >= SRAM_MIN_BITS}
    if sram_probes != set(srams):
        fail(f"SRAMs differ, simulation {sorted(sram_probes)}, netlist {sorted(srams)}")
    for name, count in pulses.items():
        if count > cycles:
            fail(f"{name} pulsed {count} times in {cycles} cycles")

    # Enabled bit-cycles per domain
    total_bits = sum(bits.values())
    rows = [("free", bits["free"], cycles)]
    rows += [(name, bits[name], pulses[name]) for name in gates]
    rows.sort(key=lambda row: -row[1] * row[2])
    enabled = sum(width * count for _, width, count in rows)
    fraction = enabled / (total_bits * cycles)

    # Report
    print(f"{'domain':<40} {'flop bits':>9} {'open':>9} {'enabled bits':>12} {'share':>7}")
    for name, width, count in rows:
        mean = width * count / cycles
        print(f"{name:<40} {width:>9} {count / cycles:>9.4f} {mean:>12.2f} {mean / total_bits:>7.3%}")
    print(f"{'total':<40} {total_bits:>9} {'':>9} {enabled / cycles:>12.2f} {fraction:>7.3%}")
    for name in sorted(sram_counts):
        size, ce_cycles, ce_measured = sram_counts[name]
        kind = "SRAM" if size >= SRAM_MIN_BITS else "flop array"
        print(f"{kind} {name}: {size} bits, enabled in {ce_measured} measured cycles, {ce_cycles} in all")
    print(f"listen: {summary['SAMPLES']} samples in {cycles} cycles, {summary['TAKES']} triggers taken")
    print(f"enabled flop bits {fraction:.3%} of {total_bits}, limit {LIMIT:.0%}")
    (run_dir / "listen_power.txt").write_text(f"{fraction:.6f} {total_bits} {cycles}\n")

    # Judge
    if summary["TAKES"] or summary["NOT_LISTEN"]:
        fail(f"{summary['TAKES']} triggers taken, so the figure is no listen figure")
    ce_sram = [name for name in sram_probes if sram_counts[name][1]]
    if ce_sram:
        fail(f"SRAM enabled: {', '.join(sorted(ce_sram))}")
    if fraction > LIMIT:
        fail(f"{fraction:.3%} of flop bits enabled, above {LIMIT:.0%}")
    print("PASS listen_power")


if __name__ == "__main__":
    main()
