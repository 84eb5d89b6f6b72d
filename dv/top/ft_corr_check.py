#!/usr/bin/env python3
# LTS correlator trace check
import argparse
import glob
import sys


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


# Value of code(v), which keeps the 11 leading bits of v
def term(value):
    if value < 1024:
        return value
    shift = value.bit_length() - 11
    return value >> shift << shift


def load(path):
    packets = []
    for line in open(path):
        fields = line.split()
        kind = fields[1]
        if kind == "S":
            packets.append({"cycle": int(fields[2]), "threshold": int(fields[3]), "span_log2": int(fields[4]), "taps_field": int(fields[5]),
                            "taps": int(fields[6], 16), "samples": [], "results": [], "sp": None, "sp_results": []})
        elif kind == "T" and packets:
            packets[-1]["sp"] = {"threshold": int(fields[3]), "span_log2": int(fields[4]), "taps_field": int(fields[5]),
                                 "taps": int(fields[6], 16)}
        elif kind == "I" and packets:
            packets[-1]["samples"].append(int(fields[3], 16))
        elif kind in "RP" and packets:
            # A result written in the cycle of a start belongs to the packet before
            late = int(fields[2]) == packets[-1]["cycle"] and len(packets) > 1
            packets[-2 if late else -1]["results" if kind == "R" else "sp_results"].append([int(x) for x in fields[3:]])
    return packets


def table(field, taps_field):
    count = 8 * min(8, max(1, taps_field // 8))
    taps = []
    for i in range(count):
        byte = field >> (8 * i) & 0xFF
        taps.append((signed(byte & 0xF, 4), signed(byte >> 4, 4)))
    return taps


# Value of code(v) as a level code
def code(value):
    if value < 1024:
        return value
    top = value.bit_length() - 1
    return 1024 * (top - 9) + (value >> (top - 10) & 1023)


# Line samples of one packet after the scale and reduction of the document
def line_samples(packet):
    values = [(signed(s & 0xFFFF, 16), signed(s >> 16 & 0xFFFF, 16)) for s in packet["samples"]]
    energy = sum(re * re + im * im for re, im in values[:16])
    top = energy.bit_length() - 1
    scale = 0 if energy < 1 << 18 else max(0, (top - 18) // 2)
    shift = scale - (1 if scale >= 2 else 0)

    def reduce(x):
        q = x if shift == 0 else (x + (1 << (shift - 1))) >> shift
        return min(2047, max(-2047, q))

    return [(reduce(re), reduce(im)) for re, im in values[16:]]


# Short-preamble results of one packet, with array A's assignment of every sample as the block received it
def expected_sp(packet, config, span_log2):
    taps = table(config["taps"], config["taps_field"])
    count = len(taps)
    threshold_product = config["threshold"] * sum(re * re + im * im for re, im in taps)
    span = 1 << span_log2
    line = line_samples(packet)
    candidate = {r[0]: r[2] for r in packet["sp_results"]}
    terms, out = [], []
    for k in range(len(packet["samples"])):
        power, limit = None, 0
        if k >= 16:
            window = line[max(0, k - 16 - count + 1):k - 15]
            if len(window) >= count and not candidate.get(k, 0):
                c_re = sum(a * tr + b * ti for (a, b), (tr, ti) in zip(window, taps))
                c_im = sum(b * tr - a * ti for (a, b), (tr, ti) in zip(window, taps))
                power = c_re * c_re + c_im * c_im
                limit = threshold_product * sum(a * a + b * b for a, b in window) >> 16
        terms.append(term(power or 0))
        total = sum(terms[-span:])
        valid = power is not None
        single = valid and power > 0 and power >= limit
        above = (valid and total > 0 and total >= span * limit) if span > 1 else single
        level = 0
        if valid:
            level = code(total) - code(span * limit) if span > 1 else code(power) - code(limit)
        out.append({"valid": valid, "power": power or 0, "limit": limit, "sum": total, "level": level,
                    "single": single, "above": above})
    return out


# Results of one packet as the Fine timing document defines them
def expected(packet, span_log2):
    groups = min(8, max(1, packet["taps_field"] // 8))
    count = 8 * groups
    taps = []
    for i in range(count):
        byte = packet["taps"] >> (8 * i) & 0xFF
        taps.append((signed(byte & 0xF, 4), signed(byte >> 4, 4)))
    tap_energy = sum(re * re + im * im for re, im in taps)
    threshold_product = packet["threshold"] * tap_energy
    span = 1 << min(6, span_log2)

    # Scale from the first 16 samples
    values = [(signed(s & 0xFFFF, 16), signed(s >> 16 & 0xFFFF, 16)) for s in packet["samples"]]
    energy = sum(re * re + im * im for re, im in values[:16])
    top = energy.bit_length() - 1
    scale = 0 if energy < 1 << 18 else max(0, (top - 18) // 2)
    half = 1 if scale >= 2 else 0
    shift = scale - half

    def reduce(x):
        q = x if shift == 0 else (x + (1 << (shift - 1))) >> shift
        return min(2047, max(-2047, q))

    # Line, correlation, window energy, threshold and span per result
    line, terms, out = [], [], []
    for k, (re, im) in enumerate(values):
        power, limit = None, 0
        if k >= 16:
            line.append((reduce(re), reduce(im)))
            window = line[-min(len(line), count):]
            energy = sum(a * a + b * b for a, b in window)
            limit = threshold_product * energy >> 16
            if len(line) >= count:
                c_re = sum(a * tr + b * ti for (a, b), (tr, ti) in zip(window, taps))
                c_im = sum(b * tr - a * ti for (a, b), (tr, ti) in zip(window, taps))
                power = c_re * c_re + c_im * c_im
        terms.append(term(power or 0))
        total = sum(terms[-span:])
        single = power is not None and power > 0 and power >= limit
        above = (power is not None and total > 0 and total >= span * limit) if span > 1 else single
        out.append({"valid": power is not None, "power": power or 0, "sum": total, "single": single,
                    "above": above, "half": half})
    return out


def main():
    parser = argparse.ArgumentParser(
        description="Recompute every LTS result of a top-level run traced with +ft_trace from the samples that "
        "entered the correlator, and compare it with the block's (build with MGO_VERILATOR_ARGS=\"-f "
        "dv/top/ft_trace.f\")")
    parser.add_argument("prefix", help="the +ft_trace prefix of the run")
    args = parser.parse_args()
    paths = sorted(glob.glob(glob.escape(args.prefix) + ".*u_corr.u_ft_probe"))
    if not paths:
        print(f"FAIL no correlator trace at {args.prefix}")
        return 1
    compared = failed = sp_compared = sp_failed = 0
    for path in paths:
        packets = load(path)
        span_log2 = packets[-1]["span_log2"] if packets else 0
        for number, packet in enumerate(packets):
            # The first start can come before the configuration is committed
            model = expected(packet, span_log2)
            errors = 0
            for got, want in zip(packet["results"], model):
                index, line, valid, tested, power, total, above, test_above, half, _, _, candidate = got
                if candidate:
                    continue
                compared += 1
                same = (valid == want["valid"] and power == want["power"] and total == want["sum"] and
                        above == want["single"] and test_above == (want["above"] and tested == 1) and
                        (index < 16 or half == want["half"]))
                if not same:
                    errors += 1
                    if errors <= 3:
                        print(f"  result {index}: block valid {valid} |c|^2 {power} S {total} above {above} test "
                              f"{test_above}, expected {int(want['valid'])} {want['power']} {want['sum']} "
                              f"{int(want['single'])} {int(want['above'] and tested == 1)}")
            failed += errors
            print(f"{path.split('.', 1)[1]} packet {number}: {len(packet['results'])} results, {errors} differ")

            # Short-preamble results, where the trace holds them
            if packet["sp"] is None:
                sp_failed += 1
                print(f"  no short-preamble configuration in the trace, so its results cannot be checked")
                continue
            sp_span_log2 = packets[-1]["sp"]["span_log2"]
            want_sp = expected_sp(packet, packet["sp"], sp_span_log2)
            errors = 0
            for got in packet["sp_results"]:
                index, tested, a_cand, _, power, limit, total, level, above, test_above = got
                want = want_sp[index]
                sp_compared += 1
                same = (power == want["power"] and limit == want["limit"] and total == want["sum"] and
                        level == want["level"] and above == want["single"] and
                        test_above == (want["above"] and tested == 1))
                if not same:
                    errors += 1
                    if errors <= 3:
                        print(f"  short-preamble result {index}: block |c|^2 {power} T {limit} S {total} level {level} "
                              f"above {above} test {test_above}, expected {want['power']} {want['limit']} "
                              f"{want['sum']} {want['level']} {int(want['single'])} "
                              f"{int(want['above'] and tested == 1)}")
            sp_failed += errors
            print(f"{path.split('.', 1)[1]} packet {number}: {len(packet['sp_results'])} short-preamble results, "
                  f"{errors} differ")
    passed = failed == 0 and compared and sp_failed == 0
    print(f"{'PASS' if passed else 'FAIL'} {compared} LTS results compared, {failed} differ; {sp_compared} "
          f"short-preamble results compared, {sp_failed} differ")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
