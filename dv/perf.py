#!/usr/bin/env python3
"""Full performance sweep of the top-level harness, run point by point in parallel."""

import math
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.realpath(os.environ.get("MGO_TEST_BUILD", os.path.join(ROOT, "build", "perf")))
JOBS = int(os.environ.get("MGO_TEST_JOBS", os.cpu_count() or 1))
RUNNER = os.path.join(ROOT, "dv", "run_tests.sh")
CARRIER = 36600.0
SNRS = [0, 5, 10, 15, 20, 25, 30]
OFFSETS = [(0.0, 0.0), (CARRIER, 40.0), (-CARRIER, -40.0)]
DETECT_RUNS = 4
DETECT_PACKETS = 256
ALARM_SHIFTS = list(range(14))
ALARM_SAMPLES = 256000
ONLY = sys.argv[sys.argv.index("--only") + 1].split(",") if "--only" in sys.argv else []


# List every point as (run name, plusargs)
def points():
    runs = []
    for n in (128, 256, 512, 1024):
        cps = [cp for cp in (8, 16, 32, 64, 128, 256) if cp <= n // 4]
        for cp in cps:
            for profile in (0, 1, 2):
                for snr in SNRS:
                    for carrier, ppm in OFFSETS:
                        name = f"loss_{n}_cp{cp}_p{profile}_{snr}db_{carrier:+.0f}"
                        args = (f"+test=perf_loss +n={n} +cp={cp} +profile={profile} +snr={snr} "
                                f"+carrier={carrier:.0f} +ppm={ppm}")
                        runs.append((name, args))

        # DC offset over the carrier range, tone spacings included
        spacing = 10.0e6 / n
        carriers = {round(CARRIER * k / 4) for k in range(-4, 5)}
        carriers |= {round(spacing * k) for k in range(-4, 5) if k and abs(spacing * k) <= CARRIER}
        for carrier in sorted(carriers):
            for snr in (0, 15, 30):
                name = f"dc_{n}_{snr}db_{carrier:+.0f}"
                args = (f"+test=perf_loss +n={n} +cp={n // 8} +profile=0 +snr={snr} +carrier={carrier} "
                        f"+ppm={carrier / 915.0e6 * 1e6:.4f} +dc=400")
                runs.append((name, args))

    for n in (128, 256, 512, 1024):
        for cp in (n // 8, n // 4):
            for k in range(DETECT_RUNS):
                runs.append((f"detect_{n}_cp{cp}_{k}",
                             f"+test=perf_detect +n={n} +cp={cp} +packets={DETECT_PACKETS}"))
    for shift in ALARM_SHIFTS:
        runs.append((f"false_alarm_qs{shift}", f"+test=perf_false_alarm +qs={shift} +samples={ALARM_SAMPLES}"))
    return runs


def run(point, seed, index, total):
    name, args = point
    subprocess.run([RUNNER, "--run", "top", name, *args.split(), f"+seed={seed}"], check=False,
                   stdout=subprocess.DEVNULL, env=dict(os.environ, MGO_TEST_BUILD=BUILD))
    name, result, summary = collect(name)
    print(f"[{index + 1}/{total}] {name}: {result}", flush=True)
    return name, result, summary


# Result and summary line of a finished point
def collect(name):
    result = "NOT RUN"
    path = os.path.join(BUILD, "top", name + ".result")
    if os.path.exists(path):
        with open(path) as f:
            result = f.read().strip()
    log = os.path.join(BUILD, "top", name, "sim.log")
    summary = None
    if os.path.exists(log):
        with open(log) as f:
            for line in f:
                if line.startswith("perf "):
                    summary = line
    return name, result, summary


def new_row():
    return {"points": 0, "passed": 0, "aborted": 0, "not run": 0, "worst": None, "min_scored": 10**9, "missed": 0}


def fields(summary):
    text = summary.split(":", 1)[1].split()
    return {text[i]: text[i + 1] for i in range(0, len(text) - 1, 2)}


def lower_bound(successes, trials):
    if successes <= 0:
        return 0.0

    def tail(p):
        return sum(math.exp(math.lgamma(trials + 1) - math.lgamma(k + 1) - math.lgamma(trials - k + 1)
                            + k * math.log(p) + (trials - k) * math.log1p(-p)) for k in range(successes, trials + 1))

    low, high = 0.0, 1.0
    for _ in range(60):
        mid = (low + high) / 2
        if tail(mid) < 0.05:
            low = mid
        else:
            high = mid
    return low


# One-sided 95 % upper bound of a Poisson mean from a count
def upper_bound(count):
    def cdf(mean):
        return sum(math.exp(k * math.log(mean) - mean - math.lgamma(k + 1)) for k in range(count + 1))

    low, high = 0.0, 10.0 * count + 10.0
    for _ in range(60):
        mid = (low + high) / 2
        if cdf(mid) > 0.05:
            low = mid
        else:
            high = mid
    return high


def main():
    runs = points()
    if "--list" in sys.argv:
        for name, args in runs:
            print(name, args)
        return 0
    if "--table" in sys.argv:
        return report([collect(name) for name, _ in runs])
    if "--no-build" not in sys.argv:
        print(f"building the top-level harness into {BUILD}/top", flush=True)
        subprocess.run([RUNNER, "--build", "top"], check=True, env=dict(os.environ, MGO_TEST_BUILD=BUILD))
    if not os.access(os.path.join(BUILD, "top", "obj", "sim"), os.X_OK):
        print("FAIL perf: the harness did not build")
        return 1

    # Run the longest points first, or only the points named by --only prefixes
    chosen = [i for i in range(len(runs)) if not ONLY or runs[i][0].startswith(tuple(ONLY))]
    order = sorted(chosen, key=lambda i: -int(re.search(r"\+n=(\d+)", runs[i][1] + " +n=128").group(1)))
    print(f"running {len(order)} points, {JOBS} at a time", flush=True)
    with ThreadPoolExecutor(JOBS) as pool:
        futures = [pool.submit(run, runs[i], 1000 + i, k, len(order)) for k, i in enumerate(order)]
        for f in futures:
            f.result()
    return report([collect(name) for name, _ in runs])


def report(results):
    # Collect
    failures = []
    loss_rows, dc_rows, detect, alarms, detect_aborted, detect_timing = {}, {}, {}, [0, 0], [], {}
    for name, result, summary in results:
        if result != "PASS":
            failures.append(f"{name}: {result}")
        if summary is None:
            if result == "PASS":
                failures.append(f"{name}: no summary line")
            parts = name.split("_")
            if parts[0] in ("loss", "dc"):
                channel = "DC" if parts[0] == "dc" else ["AWGN", "CP/8", "CP/4"][int(parts[3][1])]
                rows = dc_rows if channel == "DC" else loss_rows
                row = rows.setdefault((int(parts[1]), channel), new_row())
                row["points"] += 1
                row["not run" if result == "NOT RUN" else "aborted"] += 1
            elif parts[0] == "detect":
                detect_aborted.append((name, result))
            continue
        f = fields(summary)
        if summary.startswith("perf loss"):
            key = (int(f["n"]), "DC" if float(f["dc"]) else ["AWGN", "CP/8", "CP/4"][int(f["profile"])])
            rows = dc_rows if key[1] == "DC" else loss_rows
            row = rows.setdefault(key, new_row())
            row["points"] += 1
            row["passed"] += result == "PASS"
            row["min_scored"] = min(row["min_scored"], int(f["scored"]))
            row["missed"] += int(f["rtl_missed"])
            if int(f["scored"]) and (row["worst"] is None or float(f["loss"]) > float(row["worst"]["loss"])):
                row["worst"] = f
        elif summary.startswith("perf detect"):
            entry = detect.setdefault((int(f["n"]), int(f["cp"])), [0, 0])
            entry[0] += int(f["placed"])
            entry[1] += int(f["packets"])
            span = 2 ** min(6, int(f.get("lts_span", 0)))
            reach = min(63, span - 1 + int(f["depth"])) if span > 1 else int(f["depth"])
            detect_timing[(int(f["n"]), int(f["cp"]))] = (reach + int(f["advance"]), span, int(f.get("track", 0)))
        elif summary.startswith("perf false_alarm"):
            alarms[0] += int(f["alarms"])
            alarms[1] += int(f["samples"])

    # Print the table
    print()
    print("Implementation loss against the double-precision model (target: at most 0.5 dB on the mean per point)")
    print("(pass: points that passed; aborted: points ended by a check before scoring; not run: points without a")
    print(" result; worst loss at the point named, with its packets scored; fewest: fewest packets scored at a")
    print(" point; missed: packets without an end record over all points; ideal DC: loss of the worst point against")
    print(" the model with an ideal DC removal)")
    print(f"{'N':>5} {'channel':<7} {'points':>6} {'pass':>5} {'aborted':>7} {'not run':>7} {'worst loss':>10} "
          f"{'CP':>4} {'SNR':>4} {'carrier':>8} {'ppm':>6} {'scored':>6} {'fewest':>6} {'missed':>6} {'ideal DC':>8}")
    for key in sorted(loss_rows) + sorted(dc_rows):
        row = (loss_rows | dc_rows)[key]
        w = row["worst"]
        head = (f"{key[0]:>5} {key[1]:<7} {row['points']:>6} {row['passed']:>5} {row['aborted']:>7} "
                f"{row['not run']:>7}")
        if w is None:
            print(f"{head} {'none':>10}")
            continue
        print(f"{head} {float(w['loss']):>+9.2f}  {w['cp']:>4} {float(w['snr']):>4.0f} {float(w['carrier']):>+8.0f} "
              f"{float(w['ppm']):>+6.1f} {w['scored']:>6} {row['min_scored']:>6} {row['missed']:>6} "
              f"{float(w.get('ideal_loss', 'nan')):>+8.2f}")
    print()
    print("Detection at 3 dB, AWGN, window placed in the ISI-free part of the CP (target: at least 99 % per FFT size")
    print(" over at least 1,000 packets; fine timing programmed for the CP as the interface specification gives it for")
    print(" dispersive channels; D' + TIMING_ADVANCE: edge search depth, W - 1 more with an LTS span W, plus the advance)")
    sizes = {}
    for n, cp in sorted(detect):
        placed, total = detect[(n, cp)]
        size = sizes.setdefault(n, [0, 0])
        size[0] += placed
        size[1] += total
        reach, span, track = detect_timing[(n, cp)]
        print(f"  N = {n:>4}, CP = {cp:>3}, W = {span:>2}, TRACK {track}, D' + TIMING_ADVANCE = {reach:>3}: "
              f"{placed} of {total} "
              f"({100.0 * placed / max(total, 1):.2f} %), one-sided 95 % lower bound "
              f"{100.0 * lower_bound(placed, total):.2f} %")
    for n in sorted(sizes):
        placed, total = sizes[n]
        print(f"  N = {n:>4}, every CP: {placed} of {total} ({100.0 * placed / max(total, 1):.2f} %), one-sided 95 % "
              f"lower bound {100.0 * lower_bound(placed, total):.2f} %")
        if total < 1000:
            failures.append(f"detection at N = {n}: {total} packets counted, at least 1,000 needed")
        elif placed < 0.99 * total:
            failures.append(f"detection at N = {n}: {placed} of {total} below 99 %")
    for name, result in detect_aborted:
        print(f"  {name}: {'not run' if result == 'NOT RUN' else 'ended by a check before counting'}")
    print()
    print("False alarms on noise, QUANT_SHIFT {}..{} with levels across each octave (target: at most 1 per 10^6,"
          .format(ALARM_SHIFTS[0], ALARM_SHIFTS[-1]))
    print(" over at least 10^7 samples)")
    print(f"  {alarms[0]} in {alarms[1]} samples ({1e6 * alarms[0] / max(alarms[1], 1):.3f} per 10^6), one-sided 95 % "
          f"upper bound {1e6 * upper_bound(alarms[0]) / max(alarms[1], 1):.3f} per 10^6")
    if alarms[1] < 10**7:
        failures.append(f"false alarms: {alarms[1]} noise samples counted, at least 10^7 needed")
    print()
    for line in failures:
        print("FAIL " + line)
    passed = sum(result == "PASS" and summary is not None for _, result, summary in results)
    print(f"{passed} of {len(results)} points passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
