#!/usr/bin/env python3
# Fine-timing search trace check
import argparse
import bisect
import glob
import sys

import ft_corr_check as corr


def load_events(path):
    events, raw, flags = [], [], {}
    for line in open(path):
        fields = line.split()
        if fields[1] == "E":
            events.append((int(fields[2]), fields[3], fields[4:]))
        elif fields[1] == "W":
            raw.append(int(fields[2]))
        elif fields[1] == "F":
            flags[int(fields[2])] = int(fields[3])
    return events, raw, flags


# Sample index of the result written in each cycle
def result_cycles(path):
    cycles = {}
    for line in open(path):
        fields = line.split()
        if fields[1] == "R":
            cycles[int(fields[2])] = int(fields[3])
    return cycles


# Results of one detection as the correlator document defines them, from the samples it received
def results(packet, sp_span_log2, lts_span_log2):
    sp = corr.expected_sp(packet, packet["sp"], sp_span_log2)
    taps = corr.table(packet["taps"], packet["taps_field"])
    count = len(taps)
    threshold_product = packet["threshold"] * sum(re * re + im * im for re, im in taps)
    span = 1 << min(6, lts_span_log2)
    line = corr.line_samples(packet)
    b_cand = {r[0]: r[3] for r in packet["sp_results"]}
    lts, terms = [], []
    for k in range(len(packet["samples"])):
        power, limit = None, 0
        window = line[max(0, k - 15 - count):k - 15] if k >= 16 else []
        if len(window) >= count and not b_cand.get(k, 0):
            c_re = sum(a * tr + b * ti for (a, b), (tr, ti) in zip(window, taps))
            c_im = sum(b * tr - a * ti for (a, b), (tr, ti) in zip(window, taps))
            power = c_re * c_re + c_im * c_im
            limit = threshold_product * sum(a * a + b * b for a, b in window) >> 16
        terms.append(corr.term(power or 0))
        total = sum(terms[-span:])
        lts.append({"valid": power is not None, "power": power or 0, "sum": total,
                    "above": power is not None and total > 0 and total >= span * limit})
    return sp, lts, count, span


# Short-preamble chain with TRACK, LTS spans kept and replaced, edge search and window, by the Fine timing document
def search(args, packet, sp, lts, lts_count, span, flag_of):
    lag, n = args.lag, args.n
    sp_count = 8 * min(8, max(1, packet["sp"]["taps_field"] // 8))
    depth = min(63, span - 1 + args.depth)
    out = {"peaks": [], "closed": None, "lts": [], "window": None, "unchecked": None}
    confirmed = False
    e_first = e_last = level_max = k0 = k1 = None
    chain_open, run, seen = False, 0, False
    best = kept = start = None

    def history(position):
        k = position + lts_count - 1
        return lts[k]["power"] if 0 <= k < len(lts) else 0

    def top(position):
        return max(corr.code(history(position - j)) for j in range(span))

    for k in range(16, len(sp)):
        flag = flag_of(k)
        if flag is None:
            out["unchecked"] = f"no detector flag for result {k}"
            return out
        if not packet["sp_tested"].get(k, 1):
            out["unchecked"] = f"result {k} is not tested, and the trace does not give the gain steps"
            return out
        known = flag & 4 != 0
        aperiodic = known and flag & 1 != 0
        periodic = known and flag & 2 != 0
        if known:
            run = run + 1 if aperiodic else 0
        result = sp[k]

        # Confirmation
        if not confirmed:
            if result["above"]:
                confirmed, chain_open, run = True, True, 0
                e_first = e_last = k0 = k1 = k
                level_max = result["level"]
                out["peaks"].append(k)
            elif k - 15 >= args.confirm_periods * lag:
                out["unchecked"] = "not confirmed"
                return out
            continue

        # Chain close and later peaks
        if chain_open and (run >= (args.det_window + 1) // 2 or k - e_first >= args.search_timeout):
            chain_open = False
            out["closed"] = k
        seen = seen or aperiodic
        since = k - e_last
        phase = since % lag
        quiet = (k - k1 if k - k1 >= lag // 2 else k - k0) >= 5 * lag // 4
        peak = (result["above"] and chain_open and not aperiodic and since >= lag // 2 and
                (phase <= 2 or phase >= lag - 2) and result["level"] >= level_max - 1536 and
                not (kept is not None and quiet) and not (best is not None and seen))
        if result["above"] and (phase >= lag - 2 or phase <= lag // 8 + 2):
            if k - k1 >= lag // 2:
                k0 = k1
            k1 = k
        if peak:
            out["peaks"].append(k)
            e_last, seen = k, False
            level_max = max(level_max, result["level"])
            best = kept = start = None
            continue

        # Largest eligible span, kept after H results without a larger one, replaced by a larger one
        # that, once a span is kept, also holds a larger single result
        n_last = e_last - sp_count + 1
        position = k - lts_count + 1
        eligible = (lts[k]["valid"] and position - span + 1 - n_last >= lag and position - n_last < lag + n - 8 and
                    not (periodic and not seen))
        fresh = False
        if (eligible and lts[k]["above"] and
                (best is None or lts[k]["sum"] > best["sum"] and (kept is None or top(position) > best["top"]))):
            if kept is not None:
                out["lts"].append(f"kept span {kept} replaced by {position} at result {k}")
            best = {"position": position, "sum": lts[k]["sum"], "top": top(position), "age": 0}
            kept = start = None
            fresh = True
        if best is not None and not fresh and kept is None:
            best["age"] += 1
            if best["age"] >= 16:
                kept = best["position"]
                strongest = max(history(kept - j) for j in range(span))
                limit = corr.term(strongest) * args.edge_fraction * args.edge_fraction >> 16
                offset = 0
                for j in range(depth, 0, -1):
                    if corr.code(history(kept - j)) >= corr.code(limit):
                        offset = j
                        break
                start = (kept - offset - args.advance) % (1 << 20)
                out["lts"].append(f"span {kept} kept at result {k} (S {best['sum']}), edge {kept - offset}, "
                                  f"window {start}")
        if kept is not None and k >= start + n - 6:
            out["window"] = start
            return out
    out["unchecked"] = "no window before the trace ends"
    return out


def main():
    parser = argparse.ArgumentParser(
        description="Replay the fine-timing search of every detection in a top-level run traced with +ft_trace "
        "(FT_SPAN.TRACK with spans) from the samples and detector flags the unit received, and compare the "
        "short-preamble peaks and the window with the block's")
    parser.add_argument("prefix", help="the +ft_trace prefix of the run")
    parser.add_argument("--lag", type=int, required=True, help="DET_CFG.LAG")
    parser.add_argument("--n", type=int, required=True, help="FFT size")
    parser.add_argument("--det-window", type=int, required=True, help="DET_CFG.WINDOW")
    parser.add_argument("--search-timeout", type=int, required=True, help="FT_CFG.SEARCH_TIMEOUT")
    parser.add_argument("--confirm-periods", type=int, required=True, help="FT_CFG.CONFIRM_PERIODS")
    parser.add_argument("--edge-fraction", type=int, required=True, help="FT_CFG.EDGE_FRACTION")
    parser.add_argument("--depth", type=int, required=True, help="FT_CFG.HISTORY_DEPTH")
    parser.add_argument("--advance", type=int, required=True, help="FT_CFG.TIMING_ADVANCE")
    parser.add_argument("--verbose", action="store_true", help="print the LTS decisions of every detection")
    args = parser.parse_args()
    paths = sorted(glob.glob(glob.escape(args.prefix) + ".*u_ft_event_probe"))
    if not paths:
        print(f"FAIL no event trace at {args.prefix}")
        return 1
    checked = failed = 0
    for path in paths:
        unit = path[:-len("u_ft_event_probe")]
        events, raw, flags = load_events(path)
        packets = corr.load(unit + "u_corr.u_ft_probe")
        index_of = result_cycles(unit + "u_corr.u_ft_probe")
        if not packets or any(p["sp"] is None for p in packets):
            print(f"{unit}: no short-preamble trace, rebuild with the current probes")
            failed += 1
            continue
        sp_span_log2, lts_span_log2 = packets[-1]["sp"]["span_log2"], packets[-1]["span_log2"]
        for number, packet in enumerate(packets):
            # Flags of raw sample k, written to the flag queue 15 cycles after its push
            begin = packet["cycle"]
            end = packets[number + 1]["cycle"] if number + 1 < len(packets) else 1 << 62
            first_raw = bisect.bisect_left(raw, begin)

            def flag_of(k):
                return flags.get(raw[first_raw + k] + 15) if first_raw + k < len(raw) else None

            packet["sp_tested"] = {r[0]: r[1] for r in packet["sp_results"]}
            block_peaks = [index_of.get(c - 1) for c, kind, _ in events if begin <= c < end and kind == "peak"]
            block_window = [int(a[0]) for c, kind, a in events if begin <= c < end and kind == "window"]
            sp, lts, lts_count, span = results(packet, sp_span_log2, lts_span_log2)
            got = search(args, packet, sp, lts, lts_count, span, flag_of)
            name = f"{unit.split('.', 1)[1].rstrip('.')} detection {number}"
            if got["unchecked"]:
                print(f"{name}: not checked, {got['unchecked']}")
                failed += 1
                continue
            checked += 1
            same = got["peaks"] == block_peaks and [got["window"]] == block_window
            failed += not same
            print(f"{name}: {len(got['peaks'])} peaks, chain closed at result {got['closed']}, window "
                  f"{got['window']}, block {block_window}{'' if same else ', differ'}")
            if not same or args.verbose:
                print(f"  peaks {got['peaks']}, block {block_peaks}")
                for text in got["lts"]:
                    print(f"  {text}")
    print(f"{'PASS' if failed == 0 and checked else 'FAIL'} {checked} detections replayed, {failed} differ or "
          f"not checked")
    return 0 if failed == 0 and checked else 1


if __name__ == "__main__":
    sys.exit(main())
