#!/usr/bin/env python3
"""Detector model check: replays the dumped input through a model of the
detector equations and compares triggers and coarse frequencies."""
import bisect
import math
import sys
from pathlib import Path

import numpy as np

QUANT_MAX = 7
DC_FRAC = 16
LAG_MIN, LAG_MAX, WINDOW_MAX = 16, 128, 128
BLOCK_LOG2 = 9
LOUD_LIMIT = 8
LOUD_LEVEL = 8


def fail(reason):
    print(f"FAIL detect: {reason}")
    sys.exit(1)


def load(path):
    cfg = None
    packets, samples, trig, takes, clears, coarse, dcs = [], [], {}, [], [], [], []
    front, true_dc, bound, refused = [], [], [None], set()
    shifts, waits, gains, removed, allow = [], [], [], [], [None]
    steps, busy_edges, filter_dc, flags, settle = [], [], {}, {}, [0]
    for line in path.read_text().splitlines():
        f = line.split()
        if not f:
            continue
        if f[0] == "CFG":
            cfg = [int(v) for v in f[1:]]
        elif f[0] == "P":
            packets.append((int(f[2]), float(f[3])))
        elif f[0] == "X":
            samples.append((int(f[2]), int(f[3]), int(f[4])))
        elif f[0] == "S":
            trig[int(f[1])] = int(f[2])
        elif f[0] == "T":
            takes.append((int(f[1]), int(f[2])))
        elif f[0] == "C":
            clears.append((int(f[1]), int(f[2])))
        elif f[0] == "K":
            shifts.append((int(f[1]), int(f[2])))
        elif f[0] == "F":
            coarse.append((int(f[1]), int(f[2])))
        elif f[0] == "D":
            dcs.append((int(f[2]), int(f[3])))
        elif f[0] == "B":
            front.append((int(f[1]), int(f[2])))
        elif f[0] == "R":
            refused.add(int(f[1]))
        elif f[0] == "W":
            waits.append((int(f[1]), int(f[2])))
        elif f[0] == "G":
            gains.append((int(f[1]), int(f[2])))
        elif f[0] == "E":
            removed.append((int(f[1]), (int(f[2]), int(f[3]))))
        elif f[0] == "SETTLE":
            settle[0] = int(f[1])
        elif f[0] == "H":
            steps.append((int(f[1]), int(f[2]), int(f[3]) == 1, int(f[4])))
        elif f[0] == "U":
            busy_edges.append((int(f[1]), int(f[2])))
        elif f[0] == "DD":
            filter_dc[int(f[1])] = (int(f[2]), int(f[3]))
        elif f[0] == "L":
            flags[int(f[1])] = (int(f[2]), int(f[3]), int(f[4]))
        elif f[0] == "ALLOW":
            allow[0] = int(f[1])
        elif f[0] == "DCBOUND":
            bound[0] = float(f[1])
        elif f[0] == "Q":
            true_dc.append((int(f[1]), complex(float(f[2]), float(f[3]))))
    extra = {"waits": waits, "gains": gains, "removed": removed, "allow": allow[0], "steps": steps,
             "busy_edges": busy_edges, "filter_dc": filter_dc, "flags": flags, "settle": settle[0]}
    return cfg, packets, samples, trig, takes, clears, coarse, dcs, front, true_dc, bound[0], refused, shifts, extra


def gain_bits(step):
    """Whole bits of a held gain step: floor(S / (20 log10 2))."""
    return math.floor(step / (20.0 * math.log10(2.0)))


def loud_part(y, quant_shift):
    return y >= LOUD_LEVEL << quant_shift or y < -(LOUD_LEVEL << quant_shift)


class Blocker:
    """DC blocker of the detector, from the equations, with its settle count, loud step and reload."""

    def __init__(self, dc_shift, quant_shift):
        self.shift, self.quant_shift = dc_shift, quant_shift
        self.d = [0, 0]
        self.settle, self.settled = 1, False

    def output(self, x):
        return [v - ((self.d[part] + (1 << (DC_FRAC - 1))) >> DC_FRAC) for part, v in enumerate(x)]

    def update(self, x, y, limit, reload, hold=None):
        """One sample that reaches the blocker. limit: busy or guard; reload: packet estimate or None;
        hold: the ingress's DC during a header wait, or None."""
        settled = self.settled or self.settle >= 1 << self.shift
        if hold is not None:
            self.d = [v << DC_FRAC for v in hold]
        elif reload is not None:
            self.d = [v << DC_FRAC for v in reload]
        else:
            shift = self.shift if settled else self.settle.bit_length() - 1
            for part in range(2):
                if settled and limit and loud_part(y[part], self.quant_shift):
                    step = (LOUD_LEVEL << (self.quant_shift + DC_FRAC)) >> self.shift
                    self.d[part] += step if y[part] >= 0 else -step
                else:
                    self.d[part] += ((x[part] << DC_FRAC) - self.d[part]) >> shift
        if settled:
            self.settled = True
        else:
            self.settle += 1


def quantize(y, quant_shift):
    """Reduced-precision sample: a loud sample takes the smallest larger shift at which both parts fit."""
    shift = quant_shift
    while shift < 15 and max(abs((v + ((1 << shift) >> 1)) >> shift) for v in y) > QUANT_MAX:
        shift += 1
    return complex(*[max(-QUANT_MAX, min(QUANT_MAX, (v + ((1 << shift) >> 1)) >> shift)) for v in y])


class Level:
    """Value of a stepwise signal, read at cycles that never decrease."""

    def __init__(self, changes):
        self.changes, self.index, self.value = changes, 0, 0

    def at(self, cycle_at):
        while self.index < len(self.changes) and self.changes[self.index][0] <= cycle_at:
            self.value = self.changes[self.index][1]
            self.index += 1
        return self.value


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    dump = out_dir / "detect_dump.txt"
    if not dump.exists():
        fail(f"no dump at {dump}")
    cfg, packets, samples, trig, takes, clears, coarse, dcs, front, true_dc, dc_bound, refused, shifts, extra = \
        load(dump)
    if cfg is None or not samples:
        fail("dump has no configuration or samples")
    lag, window, thresh, rearm, hold, dc_shift, delay, quant_shift = cfg
    lag = min(max(lag, LAG_MIN), LAG_MAX)
    window = min(max(window, 1), WINDOW_MAX)
    hold = max(hold, 1)
    strobe = [s[0] for s in samples]
    n_samples = len(samples)
    print(f"model: {n_samples} samples, {len(takes)} takes, {len(clears)} clears")

    # Run membership: a clear at c starts a new run with the first sample strobed after c
    run_start = [0] * n_samples
    run_window = [window] * n_samples
    clear_cycles = [c for c, _ in clears]
    start, cur_window, ci = 0, window, 0
    for n, t in enumerate(strobe):
        while ci < len(clears) and t > clears[ci][0]:
            start, cur_window = n, min(max(clears[ci][1], 1), WINDOW_MAX)
            ci += 1
        run_start[n] = start
        run_window[n] = cur_window

    # Samples held through gain steps, from the Detector document: every sample strobed while the step is
    # busy and the first one strobed after it. The step is busy from its request (a restore one cycle
    # earlier) to the second cycle after the handshake at SETTLE 0, or to the second cycle after the
    # SETTLE-th sample strobed from the cycle after the handshake on (one cycle more for a restore).
    settle = extra["settle"]
    step_held, busy_spec = set(), []
    for request, handshake, restore, _ in extra["steps"]:
        rise = request - restore
        if settle == 0:
            fall = handshake + 2 + restore
        else:
            counted = [t for t in strobe if t >= handshake + 1]
            if len(counted) < settle:
                fail(f"step with handshake in cycle {handshake} does not settle before the end")
            fall = counted[settle - 1] + 2 + restore
        busy_spec.append((rise, fall))
        inside = [n for n, t in enumerate(strobe) if rise <= t < fall]
        after = bisect.bisect_left(strobe, fall)
        step_held.update(inside)
        if after < n_samples:
            step_held.add(after)
    edges = extra["busy_edges"]
    busy_bench = [(edges[k][0], edges[k + 1][0]) for k in range(0, len(edges) - 1, 2)]
    if busy_bench != busy_spec or any(v != 1 for _, v in edges[0::2]) or any(v != 0 for _, v in edges[1::2]):
        fail(f"bench busy times {busy_bench[:4]} differ from the specified {busy_spec[:4]}")
    for request, handshake, restore, total in extra["steps"]:
        if (handshake + 1, total) not in extra["gains"]:
            fail(f"gain sum of the step with handshake in cycle {handshake} not changed in the cycle after it")
        if not any(c == handshake + 2 for c, _ in extra["removed"]):
            fail(f"removed DC of the step with handshake in cycle {handshake} not changed two cycles after it")
    if extra["steps"]:
        print(f"model: {len(extra['steps'])} gain steps and restores at SETTLE {settle}, "
              f"{len(step_held)} samples held through them")

    def cleared_in(lo, hi):
        return any(lo <= c <= hi for c in clear_cycles)

    # Timeline of register updates: (cycle, order, kind, payload). In its cycle, a take chooses the
    # packet DC estimate first, then the sample strobed in that cycle reaches the blocker, and the
    # trigger level that sample sees is the one left by the events of earlier cycles.
    events = []
    for n, t in enumerate(strobe):
        events.append((t, -1, "strobe", n))
        if not cleared_in(t, t + 5):
            events.append((t + 6, 1, "sum", n))
        if not cleared_in(t, t + 15):
            events.append((t + 16, 2, "decide", n))
    for c, n_after in takes:
        events.append((c, -2, "choose_dc", None))
        events.append((c, 0, "launch_take", None))
        events.append((c, 3, "take", None))
    for c, w in clears:
        events.append((c, 3, "clear", w))
        events.append((c, -1, "clear_block", w))
    for c, shift in shifts:
        events.append((c, -3, "dc_shift", shift))
    events.sort(key=lambda e: (e[0], e[1]))

    # Blocker, quantizer and block means of quiet samples, from the equations of the specification
    blocker = Blocker(dc_shift, quant_shift)
    q = [0j] * n_samples
    dc_at = []
    front_level = Level(front)
    clear_set = set(clear_cycles)
    take_set = {c for c, _ in takes}
    strobe_set = set(strobe)
    block = 1 << BLOCK_LOG2
    clear_window = {c: min(max(w, 1), WINDOW_MAX) for c, w in clears}
    window_now = min(max(window, 1), WINDOW_MAX)
    count, guard, acc, loud = 0, False, [0, 0], 0
    newest_state, older_valid = "empty", False
    newest, older = None, None
    newest_cycle, older_cycle, last_take, reused, loud_blocks = -1, -1, -1, 0, 0
    expect_dcs, choices = [], {"newest": 0, "older": 0, "untrusted": 0, "detector filter": 0}
    packet_dc, reload_pending = (0, 0), False

    # Reload window and fresh mean of M quiet raw samples
    wait_level, gain_level = Level(extra["waits"]), Level(extra["gains"])
    removed_level = Level(extra["removed"])
    fresh_log2 = lag.bit_length() - 1
    fresh_length = 1 << fresh_log2
    window_open, fresh_valid, fresh, half, reload_fresh = False, False, (0, 0), [0, 0], False
    fresh_reloads, windows_opened, fresh_rejected = 0, 0, 0
    wait_samples, waiting, waiting_own = 0, set(), set()

    # Holds act only for a packet whose take handed over a block mean. The flag changes at the end of the
    # take's cycle, so a sample strobed in that cycle still sees the previous take's source.
    take_block, source_block, own_unheld = False, False, 0

    # Blocker estimate at a take: it includes every sample strobed two or more cycles earlier
    def iir_at_take(c, done):
        d = dc_at[done - 1] if done and strobe[done - 1] > c - 2 else tuple(blocker.d)
        return tuple(min(32767, (v + (1 << (DC_FRAC - 1))) >> DC_FRAC) for v in d)

    p_sum, e_sum = 0j, 0
    metric = np.zeros(n_samples)
    armed, run, trig_state = True, 0, 0
    model_trig = {}
    launches = []
    dc_after, model_flags, held_busy, held_after = {}, {}, 0, 0
    for cycle, _, kind, payload in events:
        if kind == "choose_dc":
            if newest_state == "trusted":
                expect_dcs.append((cycle, newest, "newest"))
                reused += newest_cycle < last_take
            elif older_valid:
                expect_dcs.append((cycle, older, "older"))
                reused += older_cycle < last_take
            elif newest_state in ("young", "rejected"):
                expect_dcs.append((cycle, newest, "untrusted"))
            else:
                expect_dcs.append((cycle, iir_at_take(cycle, len(dc_at)), "detector filter"))
            reload_fresh = window_open and fresh_valid
            packet_dc = expect_dcs[-1][1]
            source_block = expect_dcs[-1][2] != "detector filter"
            reload_pending = expect_dcs[-1][2] != "detector filter" or reload_fresh
            last_take = cycle
        elif kind == "dc_shift":
            blocker.shift = payload
        elif kind == "clear_block" and cycle not in strobe_set:
            window_now = clear_window[cycle]
            count = 0
            if newest_state == "young":
                newest_state = "rejected"
        elif kind == "strobe":
            n = payload
            x = samples[n][1:]
            if cycle in clear_window:
                window_now = clear_window[cycle]
            clear = cycle in clear_set
            busy = front_level.at(cycle) == 1 or cycle in take_set or trig_state == 1
            y = blocker.output(x)
            dc_at.append(tuple(blocker.d))
            shift_now = min(15, max(0, quant_shift + gain_bits(gain_level.at(cycle))))
            q[n] = quantize(y, shift_now)
            sample_loud = any(loud_part(v, quant_shift) for v in y)
            quiet = not clear and not busy
            wait_now = bool(wait_level.at(cycle))
            step_now = n in step_held and busy
            wait_samples += wait_now
            if wait_now:
                (waiting if take_block else waiting_own).add(n)
            own_unheld += (wait_now or step_now) and not take_block
            wait_dc = removed_level.at(cycle) if wait_now and take_block else None
            step_dc = removed_level.at(cycle) if step_now and take_block else None
            if step_dc is not None:
                in_busy = any(rise <= cycle < fall for rise, fall in busy_spec)
                held_busy += in_busy
                held_after += not in_busy
            reload_now = quiet and reload_pending
            if reload_now:
                reload_value = fresh if reload_fresh else packet_dc
                fresh_reloads += reload_fresh
                windows_opened += 1
                window_open, fresh_valid = True, False
            if not clear:
                blocker.update(x, y, busy or guard, reload_value if reload_now else None,
                               wait_dc if wait_dc is not None else step_dc)
            dc_after[n] = tuple(blocker.d)
            if quiet:
                reload_pending = False
            if clear or busy:
                count = 0
                if busy:
                    guard = True
                if newest_state == "young":
                    newest_state = "rejected"
                continue
            acc = [(0 if count == 0 else acc[k]) + x[k] for k in range(2)]
            if window_open and not reload_now:
                if count == fresh_length // 2 - 1:
                    half = list(acc)
                if count == fresh_length - 1:
                    if all(abs(acc[k] - 2 * half[k]) < 1 << (quant_shift + fresh_log2) for k in range(2)):
                        fresh = tuple((v + fresh_length // 2) >> fresh_log2 for v in acc)
                        fresh_valid = True
                    else:
                        fresh_rejected += 1
                if count + 1 >= min(2 * (lag + window_now + hold + 1), block):
                    window_open = False
            loud = min((0 if count == 0 else loud) + sample_loud, LOUD_LIMIT)
            age = count + 1
            trusted_next = newest_state == "trusted" or (
                newest_state == "young" and age >= lag + window_now + hold + 1)
            if count == block - 1:
                if not guard:
                    if trusted_next:
                        older, older_valid, older_cycle = newest, True, newest_cycle
                    newest = tuple((v + block // 2) >> BLOCK_LOG2 for v in acc)
                    newest_cycle = cycle
                    newest_state = "loud" if loud >= LOUD_LIMIT else "young"
                    loud_blocks += loud >= LOUD_LIMIT
                elif trusted_next:
                    newest_state = "trusted"
                guard = False
                count = 0
            else:
                if trusted_next:
                    newest_state = "trusted"
                count += 1
        elif kind == "sum":
            n = payload
            i = n - run_start[n]
            w = run_window[n]
            add = i >= lag
            remove = i >= lag + w
            new = q[n] * np.conj(q[n - lag]) if add else 0j
            if add:
                p_sum += new
                e_sum += abs(q[n]) ** 2 + abs(q[n - lag]) ** 2
            if remove:
                p_sum -= q[n - w] * np.conj(q[n - w - lag])
                e_sum -= abs(q[n - w]) ** 2 + abs(q[n - w - lag]) ** 2
            metric_inputs = (p_sum, int(round(e_sum)), i >= lag + w - 1)
            if i >= lag + w - 1 and e_sum > 0:
                metric[n] = 4 * abs(p_sum) ** 2 / e_sum ** 2
            model_trig[("metric", n)] = metric_inputs
        elif kind == "decide":
            n = payload
            p_now, e_now, ready = model_trig[("metric", n)]
            corr = 4 * int(round(abs(p_now) ** 2)) << 16
            energy_sq = e_now * e_now
            above = e_now != 0 and corr >= thresh * energy_sq
            below = e_now == 0 or corr < rearm * energy_sq
            w = run_window[n]
            if not ready:
                run, trig_state = 0, 0
            elif armed:
                run = min(run + 1, 255) if above else 0
                trig_state = int(above and run >= hold)
            elif not below:
                run = 0
            elif run + 1 >= w:
                armed, run = True, 0
            else:
                run += 1
            model_trig[n] = trig_state
            model_flags[n] = (int(ready), int(above), int(below))
        elif kind == "take":
            take_block = source_block
            armed, run, trig_state = False, 0, 0
        elif kind == "clear":
            armed, run, trig_state = True, 0, 0
            p_sum, e_sum = 0j, 0
        elif kind == "launch_take":
            launches.append((cycle, p_sum, "take"))

    # Observed trigger of each sample, one cycle after its decision
    observed_model = {}
    state = 0
    decided = {n: v for n, v in model_trig.items() if isinstance(n, int)}
    timeline = sorted([(strobe[n] + 16, 0, n) for n in decided] +
                      [(c, 1, None) for c, _ in takes] + [(c, 1, None) for c, _ in clears])
    ti = 0
    for n, t in enumerate(strobe):
        while ti < len(timeline) and timeline[ti][0] <= t + 16:
            _, kind, m = timeline[ti]
            state = decided[m] if kind == 0 else 0
            ti += 1
        observed_model[n] = state

    mismatches = [n for n in range(n_samples) if n in trig and trig[n] != observed_model[n]]
    print(f"model: trigger compared on {sum(1 for n in range(n_samples) if n in trig)} samples, "
          f"{len(mismatches)} mismatches, {sum(observed_model.values())} trigger samples")
    if mismatches:
        first = mismatches[:5]
        fail(f"trigger differs from the model at samples {first}")

    # DC filter after every sample and the period flags of every sample
    filter_dc = extra["filter_dc"]
    if len(filter_dc) != n_samples:
        fail(f"DC filter dumped after {len(filter_dc)} of {n_samples} samples")
    wrong = [n for n in range(n_samples) if filter_dc[n] != dc_after[n]]
    print(f"model: DC filter compared after {n_samples} samples, {len(wrong)} mismatches")
    if wrong:
        n = wrong[0]
        fail(f"DC filter {filter_dc[n]} after sample {n} (cycle {strobe[n]}), model {dc_after[n]}")
    if extra["steps"]:
        print(f"model: {held_busy} samples held while a step was busy, {held_after} after it")
    if extra["steps"] or extra["waits"]:
        print(f"model: {own_unheld} samples of header waits and steps not held, their take being the detector filter")
    got_flags = extra["flags"]
    if set(got_flags) != set(model_flags):
        only = sorted(set(got_flags) ^ set(model_flags))[:5]
        fail(f"period flags for {len(got_flags)} samples, model {len(model_flags)}, differing at {only}")
    wrong = [n for n in sorted(model_flags) if got_flags[n] != model_flags[n]]
    print(f"model: period flags compared on {len(model_flags)} samples, {len(wrong)} mismatches")
    if wrong:
        n = wrong[0]
        fail(f"period flags {got_flags[n]} (full, periodic, aperiodic) of sample {n}, model {model_flags[n]}")

    # Reload sources and header waits
    print(f"model: {windows_opened} reloads opened a window, {fresh_reloads} loaded a fresh mean, "
          f"{fresh_rejected} fresh means rejected by the halves check")
    if extra["waits"]:
        in_wait = sum(1 for n in waiting if trig.get(n, 0) and not trig.get(n - 1, 0))
        in_wait_own = sum(1 for n in waiting_own if trig.get(n, 0) and not trig.get(n - 1, 0))
        print(f"model: {wait_samples} samples in header waits, {in_wait} trigger events in the waits of packets "
              f"taken with a block mean, {in_wait_own} in those taken with the detector filter")
        if in_wait:
            fail(f"{in_wait} trigger events in header waits")

    # Hold-off after every clear
    for c, w in clears:
        first = next((n for n, t in enumerate(strobe) if t > c), None)
        if first is None:
            continue
        limit = first + lag + min(max(w, 1), WINDOW_MAX) - 1 + hold - 1
        early = [n for n in range(first, min(limit, n_samples)) if trig.get(n, 0)]
        if early:
            fail(f"trigger at sample {early[0]} inside the hold-off after the clear at cycle {c}")
    print(f"model: hold-off held after {len(clears)} clears")

    if len(dcs) != len(takes):
        fail(f"{len(dcs)} DC results for {len(takes)} takes")
    worst_dc = 0.0
    for (c, expect, source), got in zip(expect_dcs, dcs):
        if expect is None:
            continue
        if expect != got:
            fail(f"DC estimate {got} at the take in cycle {c}, model {expect} from the {source}")
        choices[source] += 1
        if source in ("newest", "older") and true_dc:
            at = max(bisect.bisect_left(strobe, c) - 1, 0)
            truth = [v for s0, v in true_dc if s0 <= at][-1]
            worst_dc = max(worst_dc, abs(complex(*got) - truth))
    print(f"model: DC estimate matches at {len(dcs)} takes ({choices['newest']} newest block, "
          f"{choices['older']} older block, {choices['untrusted']} untrusted block, "
          f"{choices['detector filter']} detector filter, {loud_blocks} loud blocks, "
          f"{reused} of the blocks stored before the previous take); "
          f"largest block error against the true offset {worst_dc:.1f} LSB")
    if dc_bound is not None and worst_dc > dc_bound:
        fail(f"block DC error {worst_dc:.1f} LSB exceeds {dc_bound:.1f}")

    # Coarse frequency against the model angle
    if len(coarse) != len(launches):
        fail(f"{len(coarse)} coarse results for {len(launches)} launches")
    lsb = (1 << 16) / lag
    worst = 0.0
    for (cycle, vec, _), (_, word) in zip(launches, coarse):
        if abs(vec) < 16:
            continue
        expect = math.atan2(vec.imag, vec.real) / (2 * math.pi * lag) * 2 ** 32
        err = abs(word - expect)
        err = min(err, abs(err - 2 ** 32 / lag))
        worst = max(worst, err / lsb)
        if err > 4 * lsb:
            fail(f"coarse {word} at cycle {cycle} differs from model {expect:.0f}, vector {vec}")
    print(f"model: {len(coarse)} coarse results within {worst:.2f} angle LSB of the model")

    # Detection and coarse accuracy against the known offsets
    if packets:
        take_samples = [n for _, n in takes]
        preamble = 16 * lag
        errors = []
        for index, (start, freq) in enumerate(packets):
            hit = [k for k, n in enumerate(take_samples) if start <= n < start + preamble]
            if index in refused:
                if hit:
                    fail(f"refused packet at sample {start} was taken")
                continue
            if not hit:
                fail(f"packet at sample {start} not detected within its preamble")
            errors.append(coarse[hit[0]][1] / 2 ** 32 - freq)
        false_takes = [n for n in take_samples
                       if not any(s <= n < s + preamble + 1500 for s, _ in packets)]
        peaks_metric = [metric[s:s + preamble].max() for s, _ in packets]
        quiet = np.ones(n_samples, bool)
        for s0, _ in packets:
            quiet[s0:s0 + preamble + 1500 + lag + 128] = False
        print(f"metric |P|^2/R^2 on preambles: min peak {min(peaks_metric):.3f}, "
              f"threshold {thresh / 65536:.3f}; largest outside packets {metric[quiet].max():.3f}")
        rms = float(np.sqrt(np.mean(np.square(errors))))
        worst = float(np.max(np.abs(errors)))
        print(f"coarse error at take: rms {rms:.2e}, worst {worst:.2e} turns/sample")
        print(f"detected {len(packets) - len(refused)} of {len(packets) - len(refused)} packets "
              f"({len(refused)} refused), {len(false_takes)} takes outside packets")
        if false_takes:
            fail(f"take at sample {false_takes[0]} outside every packet")
    else:
        rising = sum(1 for n in range(1, n_samples) if trig.get(n, 0) and not trig.get(n - 1, 0))
        allowed = extra["allow"] or 0
        print(f"noise: {rising} trigger events in {n_samples} samples ({allowed} allowed), largest metric "
              f"{metric.max():.3f} against threshold {thresh / 65536:.3f}")
        if rising > allowed:
            fail(f"{rising} false triggers in {n_samples} noise samples")

    print("PASS detect")


if __name__ == "__main__":
    main()
