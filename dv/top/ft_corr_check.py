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
                            "taps": int(fields[6], 16), "samples": [], "results": []})
        elif kind == "I" and packets:
            packets[-1]["samples"].append(int(fields[3], 16))
        elif kind == "R" and packets:
            # A result written in the cycle of a start belongs to the packet before
            late = int(fields[2]) == packets[-1]["cycle"] and len(packets) > 1
            packets[-2 if late else -1]["results"].append([int(x) for x in fields[3:]])
    return packets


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
    compared = failed = 0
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
    print(f"{'PASS' if failed == 0 and compared else 'FAIL'} {compared} LTS results compared, {failed} differ")
    return 0 if failed == 0 and compared else 1


if __name__ == "__main__":
    sys.exit(main())
