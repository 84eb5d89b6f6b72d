#!/usr/bin/env python3
"""Coverage merge and report"""

import argparse
import collections
import glob
import os
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Files by unit, first match wins
UNITS = [
    ("cfg", ("mgo_cfg",)),
    ("seq", ("mgo_seq",)),
    ("ingress", ("mgo_ingress",)),
    ("detect", ("mgo_detect",)),
    ("derot", ("mgo_derot",)),
    ("finetime", ("mgo_finetime",)),
    ("fft", ("mgo_fft",)),
    ("chanest", ("mgo_chanest", "mgo_recip_seed")),
    ("pilot", ("mgo_pilot",)),
    ("eq", ("mgo_eq",)),
    ("egress", ("mgo_egress",)),
    ("common", ("mgo_fifo", "mgo_sram_sp", "mgo_clock_gate", "mgo_reset_sync")),
    ("top", ("mgo_ofdmrx", "mgo_rx_core")),
]

# Verilator gives a package function points only in a build that never calls it, so packages are printed
# but not held to the target
UNMEASURED = ("packages",)


def unit_of(path):
    name = os.path.basename(path)
    if name.endswith("_pkg.sv"):
        return "packages"
    for unit, prefixes in UNITS:
        if any(name == p + ".sv" or name.startswith(p + "_") for p in prefixes):
            return unit
    return "other"


def parse_points(path):
    """Yield (keys, count) for every point of a coverage data file."""
    with open(path, encoding="latin-1") as data:
        for raw in data:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit(" ", 1)
            keys = {}
            for item in body[3:-1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    keys[key] = value
            yield keys, int(count)


def span_lines(keys):
    lines = set()
    for part in keys.get("S", "").split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def parse_args():
    parser = argparse.ArgumentParser(description="Merge the coverage data of a build and report it per unit")
    parser.add_argument("build", help="coverage build folder")
    parser.add_argument("--units", default="",
                        help="units to print and hold to the target, separated by spaces or commas (all by default)")
    parser.add_argument("--runs", default="",
                        help="runs whose data is merged, separated by spaces or commas (all by default)")
    parser.add_argument("--no-bins", action="store_true",
                        help="the build holds no top-level runs, so the functional bins are not summed")
    return parser.parse_args()


def names(text):
    return [name for name in text.replace(",", " ").split() if name]


def main():
    args = parse_args()
    build = args.build
    units_wanted = names(args.units)
    runs_wanted = names(args.runs)
    known_units = [u for u, _ in UNITS] + ["other", "packages"]
    unknown = [u for u in units_wanted if u not in known_units]
    if unknown:
        print(f"FAIL coverage: no unit named {', '.join(unknown)} (units: {', '.join(known_units)})")
        return 1

    # Each run writes its data in its own folder, <build>/<test>/<run>
    def run_of(path):
        return os.path.basename(os.path.dirname(path))

    def selected(path):
        return not runs_wanted or run_of(path) in runs_wanted

    # Merge the data files of every selected run
    files = sorted(glob.glob(os.path.join(build, "**", "coverage*.dat"), recursive=True))
    files = [f for f in files if run_of(f) != "merged" and selected(f)]
    if not files:
        print("FAIL coverage: no coverage data files under " + build)
        return 1
    logs = [log for log in sorted(glob.glob(os.path.join(build, "*", "*", "sim.log"))) if selected(log)]
    missing = sorted(set(runs_wanted) - {run_of(log) for log in logs})
    for run in missing:
        print(f"run {run} was not run in {build}")
    if runs_wanted:
        print(f"coverage of {len(logs)} selected runs: {', '.join(sorted(run_of(log) for log in logs))}")

    # Every run must have written its data, or its test would count as not run
    silent = []
    for log in logs:
        run = os.path.dirname(log)
        if not glob.glob(os.path.join(run, "coverage*.dat")):
            silent.append(os.path.relpath(run, build))
    for run in silent:
        print(f"run {run} wrote no coverage data")
    merged = os.path.join(build, "merged", "coverage.dat")
    os.makedirs(os.path.dirname(merged), exist_ok=True)
    print(f"merging {len(files)} coverage data files into {merged}")
    subprocess.run(["verilator_coverage", "-write", merged] + files, check=True)

    # Sum points over instances and builds
    points = collections.Counter()
    spans = {}
    for keys, count in parse_points(merged):
        path = keys.get("f", "")
        if not path.startswith("rtl/") or path.startswith("rtl/chk/"):
            continue
        kind = keys.get("t", "")
        ident = (path, int(keys.get("l", "0")), keys.get("n", ""), kind, keys.get("o", ""))
        points[ident] += count
        spans.setdefault(ident, set()).update(span_lines(keys))

    # Line, branch and toggle figures per unit and per file
    line_hits = collections.defaultdict(dict)  # file -> line -> hit
    stats = collections.defaultdict(lambda: collections.Counter())
    uncovered_branches = []
    for ident, count in points.items():
        path, line, _, kind, comment = ident
        unit = unit_of(path)
        if kind in ("line", "branch"):
            for covered_line in spans[ident]:
                line_hits[path][covered_line] = line_hits[path].get(covered_line, False) or count > 0
        if kind == "branch":
            stats[unit]["branch"] += 1
            stats[path]["branch"] += 1
            if count > 0:
                stats[unit]["branch_hit"] += 1
                stats[path]["branch_hit"] += 1
            else:
                uncovered_branches.append((path, line, comment))
        elif kind == "toggle":
            stats[unit]["toggle"] += 1
            if count > 0:
                stats[unit]["toggle_hit"] += 1
    uncovered_lines = []
    for path, lines in line_hits.items():
        unit = unit_of(path)
        for line, hit in lines.items():
            for key in (unit, path):
                stats[key]["line"] += 1
                stats[key]["line_hit"] += int(hit)
            if not hit:
                uncovered_lines.append((path, line))

    # Print the table
    below = []
    print()
    print(f"{'Unit or file':34} {'Lines':>15} {'Branches':>15} {'Toggles (unit runs)':>22}  Target")
    for unit in units_wanted or known_units:
        if unit not in stats:
            if units_wanted:
                print(f"{unit:34} no points in the selected runs")
                below.append(unit)
            continue
        s = stats[unit]
        line_pct = percent(s["line_hit"], s["line"])
        branch_pct = percent(s["branch_hit"], s["branch"])
        toggle = f"{percent(s['toggle_hit'], s['toggle']):5.1f}% of {s['toggle']:6d}" if s["toggle"] else "none"
        met = line_pct >= LINE_TARGET and branch_pct >= BRANCH_TARGET
        if not met and unit not in UNMEASURED:
            below.append(unit)
        print(f"{unit:34} {line_pct:5.1f}% {s['line_hit']:4d}/{s['line']:<4d} "
              f"{branch_pct:5.1f}% {s['branch_hit']:4d}/{s['branch']:<4d} {toggle:>22}  "
              f"{'not judged' if unit in UNMEASURED else 'met' if met else 'BELOW'}")
        for path in sorted(p for p in line_hits if unit_of(p) == unit):
            f = stats[path]
            print(f"  {os.path.basename(path):32} {percent(f['line_hit'], f['line']):5.1f}% "
                  f"{f['line_hit']:4d}/{f['line']:<4d} {percent(f['branch_hit'], f['branch']):5.1f}% "
                  f"{f['branch_hit']:4d}/{f['branch']:<4d}")

    # List what was not reached
    if units_wanted:
        uncovered_lines = [(p, n) for p, n in uncovered_lines if unit_of(p) in units_wanted]
        uncovered_branches = [(p, n, c) for p, n, c in uncovered_branches if unit_of(p) in units_wanted]
    listing = os.path.join(build, "merged", "uncovered.txt")
    with open(listing, "w") as out:
        for path, line in sorted(uncovered_lines):
            out.write(f"{path}:{line} line\n")
        for path, line, comment in sorted(uncovered_branches):
            out.write(f"{path}:{line} branch {comment}\n")
    print(f"\n{len(uncovered_lines)} lines and {len(uncovered_branches)} branches not reached, listed in {listing}")

    # Sum the functional bins of the top-level runs, and name the runs that hit each
    bins = collections.OrderedDict()
    hit_by = collections.defaultdict(list)
    bin_files = [f for f in sorted(glob.glob(os.path.join(build, "**", "functional_coverage.txt"), recursive=True))
                 if selected(f)]
    for path in bin_files:
        with open(path) as data:
            for raw in data:
                if not raw.strip():
                    continue
                name, count = raw.rsplit(None, 1)
                bins[name] = bins.get(name, 0) + int(count)
                if int(count) > 0:
                    hit_by[name].append(run_of(path))
    if args.no_bins:
        print(f"\nFunctional bins not summed: the measurement holds no top-level runs ({len(bin_files)} files)")
    else:
        print(f"\nFunctional bins from {len(bin_files)} top-level runs")
        if not bin_files:
            print("FAIL coverage: no functional coverage files")
            return 1
        empty = [name for name, count in bins.items() if count == 0]
        for name, count in bins.items():
            runs = sorted(set(hit_by[name]))
            shown = ", ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
            print(f"  {name:64} {count:10d}  {'EMPTY' if count == 0 else shown}")
        print(f"{len(bins) - len(empty)} of {len(bins)} functional bins hit")

    if silent:
        print(f"FAIL coverage: {len(silent)} runs wrote no coverage data")
        return 1
    if missing:
        print(f"FAIL coverage: {len(missing)} selected runs were not run")
        return 1
    if below:
        print(f"FAIL coverage: below {LINE_TARGET:.0f}% lines or {BRANCH_TARGET:.0f}% branches in {', '.join(below)}")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
