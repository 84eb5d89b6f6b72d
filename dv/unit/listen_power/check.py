#!/usr/bin/env python3
"""Listen power check."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "syn"))
import flop_domains  # noqa: E402

LIMIT = 0.05
PROBE_PREFIX = "tb_listen_power.u_dut."
PROBE_SUFFIX = ".u_power_probe"
RECEIVER_PREFIX = re.compile(r"^(g_rx\[\d+\])\.u_rx_core\.")
MODEL_SUFFIX = re.compile(r"\.g_large\.g_\w+\.u_macro\.u_model$|\.g_64x32\.g_slice\[\d+\]\.u_macro\.u_model$")
SUMMARY_KEYS = ("CYCLES", "RECEIVERS", "TAKES", "NOT_LISTEN")
DOMAINS = Path(__file__).resolve().parent / "domains.txt"


def fail(reason):
    print(f"FAIL listen_power: {reason}")
    sys.exit(1)


def instance(path):
    if not path.startswith(PROBE_PREFIX) or not path.endswith(PROBE_SUFFIX):
        fail(f"probe path {path} outside the quad")
    return path[len(PROBE_PREFIX):-len(PROBE_SUFFIX)]


def read_table(path):
    bits, srams, digest = {}, {}, None
    if not path.exists():
        fail(f"no flop table at {path}; run make synth and make listen-domains")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if fields[:3] == ["#", "RTL", "sha256"] and len(fields) == 4:
            digest = fields[3]
        elif not fields or fields[0].startswith("#"):
            continue
        elif fields[0] == "FLOPS" and len(fields) == 3:
            bits[fields[1]] = int(fields[2])
        elif fields[0] == "SRAM" and len(fields) == 4:
            # A wrapper may hold several macros, whose bits add up
            srams[fields[1]] = srams.get(fields[1], 0) + int(fields[2]) * int(fields[3])
        else:
            fail(f"{path.name} line {number} not understood: {line}")
    if "free" not in bits:
        fail(f"{path.name} has no free-running domain")
    if digest is None:
        fail(f"{path.name} does not name the RTL it was synthesized from")
    return bits, srams, digest


def read_counts(path):
    pulses, srams, macros, summary = {}, {}, {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if fields and fields[0] == "GATE" and len(fields) == 3:
            pulses[instance(fields[1])] = int(fields[2])
        elif fields and fields[0] == "SRAM" and len(fields) == 5:
            srams[instance(fields[1])] = tuple(int(v) for v in fields[2:])
        elif fields and fields[0] == "MACRO" and len(fields) == 5:
            model = instance(fields[1])
            if not MODEL_SUFFIX.search(model):
                fail(f"macro model {model} is not behind an SRAM wrapper")
            # Add up the bits of a wrapper's macros, which share their enables
            wrapper = MODEL_SUFFIX.sub("", model)
            size, ce_cycles, ce_measured = (int(v) for v in fields[2:])
            held = macros.get(wrapper, (0, 0, 0))
            macros[wrapper] = (held[0] + size, max(held[1], ce_cycles), max(held[2], ce_measured))
        elif fields and fields[0] in SUMMARY_KEYS and len(fields) == 2:
            summary[fields[0]] = int(fields[1])
        elif fields and fields[0] == "SAMPLES" and len(fields) == 3:
            summary[f"SAMPLES {fields[1]}"] = int(fields[2])
        else:
            fail(f"{path.name} line {number} not understood: {line}")
    missing = [key for key in SUMMARY_KEYS if key not in summary]
    if missing:
        fail(f"{path.name} lacks {', '.join(missing)}")
    unwrapped = sorted(set(macros) - set(srams))
    if unwrapped:
        fail(f"macro models without a counted SRAM wrapper: {', '.join(unwrapped)}")
    return pulses, srams, macros, summary


def receiver_of(name):
    match = RECEIVER_PREFIX.match(name)
    return match.group(1) if match else "quad"


def main():
    run_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    counts = run_dir / "listen_counts.txt"
    if not counts.exists():
        fail(f"no counts at {counts}")
    pulses, sram_counts, macro_counts, summary = read_counts(counts)
    bits, srams, digest = read_table(DOMAINS)
    cycles = summary["CYCLES"]
    if cycles == 0:
        fail("no cycles measured")

    # Say whether the flop table describes the current RTL
    current = flop_domains.rtl_digest()
    if digest == current:
        print(f"domains: {DOMAINS.name} was synthesized from the current RTL")
    else:
        print(f"WARNING: {DOMAINS.name} was synthesized from RTL {digest[:12]}, the current RTL is {current[:12]}; "
              "run make synth and make listen-domains")

    # Match probes to the netlist
    gates = set(bits) - {"free"}
    if set(pulses) != gates:
        only_sim = sorted(set(pulses) - gates)
        only_netlist = sorted(gates - set(pulses))
        fail(f"gates differ, simulation only {only_sim}, netlist only {only_netlist}")
    if set(macro_counts) != set(srams):
        only_sim = sorted(set(macro_counts) - set(srams))
        only_netlist = sorted(set(srams) - set(macro_counts))
        fail(f"SRAM macros differ, simulation only {only_sim}, netlist only {only_netlist}")
    for name, (size, _, _) in macro_counts.items():
        if size != srams[name] or size != sram_counts[name][0]:
            fail(f"SRAM {name} holds {size} bits in simulation, {srams[name]} in the netlist")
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

    # Report every domain, then each receiver
    print(f"{'domain':<56} {'flop bits':>9} {'open':>9} {'enabled bits':>12} {'share':>7}")
    for name, width, count in rows:
        mean = width * count / cycles
        if count:
            print(f"{name:<56} {width:>9} {count / cycles:>9.4f} {mean:>12.2f} {mean / total_bits:>7.3%}")
    closed = [(name, width) for name, width, count in rows if not count]
    print(f"{f'{len(closed)} gates closed throughout':<56} {sum(w for _, w in closed):>9} {0:>9.4f} {0:>12.2f} "
          f"{0:>7.3%}")
    print(f"{'total':<56} {total_bits:>9} {'':>9} {enabled / cycles:>12.2f} {fraction:>7.3%}")
    for receiver in sorted({receiver_of(name) for name, _, _ in rows} - {"quad"}):
        mine = [(w, c) for name, w, c in rows if receiver_of(name) == receiver]
        print(f"{receiver}: {sum(w for w, _ in mine)} flop bits behind gates, "
              f"{sum(w * c for w, c in mine) / cycles:.2f} of them enabled per cycle")
    for name in sorted(sram_counts):
        size, ce_cycles, ce_measured = macro_counts.get(name, sram_counts[name])
        kind = "SRAM macro" if name in macro_counts else "flop array"
        print(f"{kind} {name}: {size} bits, enabled in {ce_measured} measured cycles, {ce_cycles} in all")
    samples = [summary[key] for key in sorted(summary) if key.startswith("SAMPLES ")]
    if len(samples) != summary["RECEIVERS"]:
        fail(f"samples counted for {len(samples)} of {summary['RECEIVERS']} receivers")
    print(f"listen: {summary['RECEIVERS']} receivers, {min(samples)} to {max(samples)} samples each in {cycles} "
          f"cycles, {summary['TAKES']} triggers taken")
    print(f"enabled flop bits {fraction:.3%} of {total_bits}, limit {LIMIT:.0%}")
    (run_dir / "listen_power.txt").write_text(f"{fraction:.6f} {total_bits} {cycles} {digest == current}\n")

    # Judge
    if summary["TAKES"] or summary["NOT_LISTEN"]:
        fail(f"{summary['TAKES']} triggers taken, so the figure is no listen figure")
    ce_sram = [name for name, (_, ce_cycles, _) in macro_counts.items() if ce_cycles]
    if ce_sram:
        fail(f"SRAM enabled: {', '.join(sorted(ce_sram))}")
    if fraction > LIMIT:
        fail(f"{fraction:.3%} of flop bits enabled, above {LIMIT:.0%}")
    print("PASS listen_power")


if __name__ == "__main__":
    main()
