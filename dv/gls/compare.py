#!/usr/bin/env python3
"""Compare the netlist's response with the RTL's on the same stimulus."""

import argparse
import sys

UNKNOWN = set("xXzZ")


def read_records(path, want_stimulus):
    """Return the field names and the per-cycle fields of a record file."""
    names, rows = None, []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line:
                continue
            if line.startswith("#"):
                names = line[1:].split()
                continue
            fields = line.split()
            if names is None or len(fields) != len(names):
                sys.exit(f"FAIL gls: {path} line {number} does not parse ({len(fields)} fields): {line[:80]}")
            rows.append(dict(zip(names, fields)))
    if names is None:
        sys.exit(f"FAIL gls: {path} has no header line")
    if want_stimulus and "|" not in names:
        sys.exit(f"FAIL gls: {path} holds no stimulus")
    return names, rows


def value(text):
    return int(text, 16)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("record", help="stimulus and RTL response, one line per cycle")
    parser.add_argument("netlist", help="netlist response, one line per cycle")
    args = parser.parse_args()

    names, rtl = read_records(args.record, True)
    outputs, gates = read_records(args.netlist, False)
    response = names[names.index("|") + 1:]
    if outputs != response:
        sys.exit("FAIL gls: the netlist response fields differ from the record's")
    print(f"compare: {len(rtl)} cycles recorded from the RTL, {len(gates)} played on the netlist")

    failures = []
    if len(gates) < len(rtl):
        failures.append(f"the netlist run stopped after {len(gates)} of {len(rtl)} cycles")

    # Find the release of reset, the first cycle with rst_n high after it was low
    released = None
    for cycle in range(1, len(rtl)):
        if rtl[cycle]["rst_n"] == "1" and any(row["rst_n"] == "0" for row in rtl[:cycle]):
            released = cycle
            break
    if released is None:
        sys.exit("FAIL gls: the record never releases reset")

    # Check every output bit on every cycle from the release of reset on
    unknown_cycles, mismatch_cycles = 0, 0
    first_unknown, first_mismatch = {}, {}
    beats = {"m_axis": ([], []), "gain": ([], []), "apb": ([], [])}
    for cycle in range(released, min(len(rtl), len(gates))):
        stimulus, expected, got = rtl[cycle], rtl[cycle], gates[cycle]
        unknown = [name for name in response if UNKNOWN & set(got[name])]
        differ = [name for name in response if name not in unknown and value(got[name]) != value(expected[name])]
        for name in unknown:
            first_unknown.setdefault(name, cycle)
        for name in differ:
            first_mismatch.setdefault(name, cycle)
        unknown_cycles += bool(unknown)
        mismatch_cycles += bool(differ)

        # Collect the transfers of each interface on both sides
        for side, row in ((0, expected), (1, got)):
            def known(*fields):
                return all(not (UNKNOWN & set(row[field])) for field in fields)

            if known("m_axis_tvalid") and row["m_axis_tvalid"] == "1" and stimulus["m_axis_tready"] == "1":
                beats["m_axis"][side].append((cycle, row["m_axis_tdata"], row["m_axis_tuser"], row["m_axis_tlast"]))
            if known("gain_valid") and row["gain_valid"] == "1" and stimulus["gain_ready"] == "1":
                beats["gain"][side].append((cycle, row["gain_step"]))
            access = stimulus["psel"] == "1" and stimulus["penable"] == "1"
            if access and known("pready") and row["pready"] == "1":
                data = row["prdata"] if stimulus["pwrite"] == "0" else "-"
                beats["apb"][side].append((cycle, data, row["pslverr"]))

    # Compare the transfers one for one
    print(f"compare: from cycle {released} (release of reset) to cycle {len(rtl) - 1}")
    print(f"{'Interface':<10} {'RTL':>6} {'netlist':>8} {'equal':>6}")
    for name, (expected, got) in beats.items():
        equal = sum(1 for a, b in zip(expected, got) if a == b)
        print(f"{name:<10} {len(expected):>6} {len(got):>8} {equal:>6}")
        if len(expected) != len(got) or equal != len(expected):
            where = next((a for a, b in zip(expected, got) if a != b), None)
            failures.append(f"{name} transfers: RTL {len(expected)}, netlist {len(got)}, {equal} equal"
                            + (f", first difference at RTL {where}" if where else ""))
    if not beats["m_axis"][0]:
        failures.append("the record holds no output beat, so nothing was compared")

    # Report unknown and differing outputs by name
    for name, cycle in sorted(first_unknown.items(), key=lambda item: item[1]):
        failures.append(f"{name} unknown from cycle {cycle} ({gates[cycle][name]})")
    for name, cycle in sorted(first_mismatch.items(), key=lambda item: item[1]):
        failures.append(f"{name} differs first at cycle {cycle}: RTL {rtl[cycle][name]}, netlist {gates[cycle][name]}")
    print(f"compare: {unknown_cycles} cycles with an unknown output, {mismatch_cycles} cycles with a differing output")

    if failures:
        for text in failures[:20]:
            print(f"  {text}")
        print(f"FAIL gls: {failures[0]}")
        sys.exit(1)
    print(f"PASS gls: {len(beats['m_axis'][0])} output beats, {len(beats['gain'][0])} gain steps and "
          f"{len(beats['apb'][0])} APB transfers equal, every output known and equal on "
          f"{len(rtl) - released} cycles after reset")


if __name__ == "__main__":
    main()
