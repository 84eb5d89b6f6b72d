#!/usr/bin/env python3
# Layout result table
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"

# Metrics file and key prefix of the timing reported after each stop stage
STAGE_METRICS = {
    "synth": None,
    "floorplan": ("2_1_floorplan.json", "floorplan"),
    "place": ("3_5_place_dp.json", "detailedplace"),
    "cts": ("4_1_cts.json", "cts"),
    "route": ("5_1_grt.json", "globalroute"),
    "finish": ("6_report.json", "finish"),
}
ROUTED = ("route", "finish")


class ReportError(Exception):
    pass


def load_metrics(log_dir, name):
    path = log_dir / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} does not parse: {error}") from error


def metric(metrics, key, source):
    if key not in metrics:
        raise ReportError(f"{source} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{source}: {key} is not a number ({value!r})")
    return value


def synth_cells(stat_path):
    if not stat_path.is_file():
        raise ReportError(f"missing report {stat_path}")

    # Split the report into its module sections
    sections = {}
    name = None
    for line in stat_path.read_text().splitlines():
        match = re.match(r"^=== (.+) ===$", line)
        if match:
            name = match.group(1)
            sections[name] = {"total": None, "buffers": 0}
            continue
        if name is None:
            continue
        match = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
        if match:
            sections[name]["total"] = int(match.group(1))
        match = re.match(r"^\s*(\d+)\s+\S+\s+sg13g2_buf_\d+$", line)
        if match:
            sections[name]["buffers"] += int(match.group(1))

    # Take the whole design from the hierarchy section when modules were kept
    if "design hierarchy" in sections:
        whole = sections["design hierarchy"]
    elif len(sections) == 1:
        whole = next(iter(sections.values()))
    else:
        raise ReportError(f"{stat_path} has {len(sections)} module sections and no design hierarchy")
    if whole["total"] is None:
        raise ReportError(f"{stat_path} has no cell total")
    return whole["total"], whole["buffers"]


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: pnr_table.py RUN_DIR DESIGN STAGE HOLD_MARGIN_NS")
    run_dir = Path(sys.argv[1])
    design = sys.argv[2]
    stage = sys.argv[3]
    try:
        hold_margin = float(sys.argv[4])
    except ValueError:
        sys.exit(f"FAIL pnr: hold margin {sys.argv[4]!r} is not a number")
    if stage not in STAGE_METRICS:
        sys.exit(f"pnr_table: unknown stage {stage}")
    log_dir = run_dir / "logs" / PLATFORM / design / "base"
    report_dir = run_dir / "reports" / PLATFORM / design / "base"

    # Read the stop stage's metrics and the routing checks
    print(f"pnr_table: reading {log_dir}")
    try:
        synth_total, synth_buffers = synth_cells(report_dir / "synth_stat.txt")
        if stage == "synth":
            print(f"\nSynthesis of {design}")
            print(f"  Cells after synthesis    {synth_total}")
            print(f"  Buffers after synthesis  {synth_buffers}\n")
            print(f"PASS pnr: {design} synthesized, no layout figures checked")
            return 0
        file_name, prefix = STAGE_METRICS[stage]
        metrics = load_metrics(log_dir, file_name)

        def get(key):
            return metric(metrics, f"{prefix}__{key}", file_name)

        rows = [
            ("Cells after synthesis", f"{synth_total}"),
            ("Buffers after synthesis", f"{synth_buffers}"),
            (f"Standard cells after {stage}", f"{get('design__instance__count__stdcell'):.0f}"),
            ("Macros", f"{get('design__instance__count__macros'):.0f}"),
            ("Cell area (um^2)", f"{get('design__instance__area'):.0f}"),
            ("Core area (um^2)", f"{get('design__core__area'):.0f}"),
            ("Utilization (%)", f"{100 * get('design__instance__utilization'):.1f}"),
        ]
        setup_ws = get("timing__setup__ws__corner:slow")
        setup_tns = get("timing__setup__tns__corner:slow")
        hold_ws = get("timing__hold__ws__corner:fast")
        hold_tns = get("timing__hold__tns__corner:fast")
        rows += [
            ("Worst setup slack, slow corner (ns)", f"{setup_ws:.3f}"),
            ("Setup TNS, slow corner (ns)", f"{setup_tns:.3f}"),
            ("Worst hold slack, fast corner (ns)", f"{hold_ws:.3f}"),
            ("Hold TNS, fast corner (ns)", f"{hold_tns:.3f}"),
        ]
        drc = antenna = None
        if stage in ROUTED:
            route = load_metrics(log_dir, "5_2_route.json")
            drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
            antenna = metric(route, "detailedroute__antenna__violating__nets", "5_2_route.json")
            rows += [("Router DRC violations", f"{drc:.0f}"), ("Antenna violations (nets)", f"{antenna:.0f}")]
        else:
            rows += [("Router DRC violations", f"not run (stopped at {stage})"),
                     ("Antenna violations (nets)", f"not run (stopped at {stage})")]
    except ReportError as error:
        print(f"FAIL pnr: {error}")
        return 1

    # Print the table
    width = max(len(name) for name, _ in rows)
    print(f"\nLayout of {design}, stopped after {stage}")
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")
    print()

    # Check the sign-off figures that the stage reached
    failures = []
    if setup_ws < 0:
        failures.append(f"setup slack {setup_ws:.3f} ns at the slow corner")
    if hold_ws < hold_margin:
        failures.append(f"hold slack {hold_ws:.3f} ns at the fast corner, under the {hold_margin} ns margin")
    if drc is not None and drc > 0:
        failures.append(f"{drc:.0f} router DRC violations")
    if antenna is not None and antenna > 0:
        failures.append(f"{antenna:.0f} nets with antenna violations")
    for failure in failures:
        print(f"FAIL pnr: {design}: {failure}")
    if failures:
        return 1
    checked = "setup, hold" + (", DRC and antenna" if stage in ROUTED else "")
    print(f"PASS pnr: {design} after {stage}: {checked} met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
