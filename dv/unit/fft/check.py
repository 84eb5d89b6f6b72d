#!/usr/bin/env python3
"""Check dumped FFT outputs against numpy.fft after scaling by the reported exponent."""

import pathlib
import sys

import numpy as np

import functools
import itertools

# Rounding noise per complex output of one stage in stored LSB^2: a halving rounds half up (1/8 per
# component on the sum, bias included) and the product is rounded to nearest (1/12 per component)
NOISE_HALVING = (2 * 0.125 + 2 / 12) / 2
NOISE_PLAIN = (2 / 12) / 2

# Twiddle rounding to 15 fraction bits adds relative noise of at most 2^-16 per component per stage
TWIDDLE_RELATIVE = 2.0 ** -16

# Margin of the bound over the noise model
MARGIN = 2.0


@functools.lru_cache(maxsize=None)
def noise_bound(stages, exponent):
    """Largest output noise variance over every placement of the halvings that sums to the exponent."""
    worst = None
    for first in (0, 1, 2):
        for rest in itertools.product((0, 1), repeat=stages - 1):
            shifts = (first,) + rest
            if sum(shifts) != exponent:
                continue
            variance = 0.0
            for stage, shift in enumerate(shifts):
                gain = 1.0
                for later in shifts[stage + 1:]:
                    gain *= 2.0 / 4.0 ** later
                variance += (NOISE_HALVING if shift else NOISE_PLAIN) * gain
            worst = variance if worst is None else max(worst, variance)
    return worst


def parse(path):
    symbols = []
    cycles = {}
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines):
        fields = lines[index].split()
        if not fields:
            index += 1
            continue
        if fields[0] == "cycles":
            cycles[int(fields[1])] = int(fields[2])
            index += 1
            continue
        if fields[0] != "sym":
            raise ValueError(f"unparsed line {index + 1}: {lines[index][:60]}")
        pkt, kind, number, size, exponent = (int(value) for value in fields[2:7])
        values_in = np.array(lines[index + 1].split()[1:], dtype=np.int64)
        values_out = np.array(lines[index + 2].split()[1:], dtype=np.int64)
        if lines[index + 1].split()[0] != "in" or lines[index + 2].split()[0] != "out":
            raise ValueError(f"bad symbol record at line {index + 1}")
        if len(values_in) != 2 * size or len(values_out) != 2 * size:
            raise ValueError(f"symbol at line {index + 1} has the wrong length")
        symbols.append({
            "signal": fields[7] if len(fields) > 7 else "unknown",
            "pkt": pkt, "kind": kind, "number": number, "size": size, "exponent": exponent,
            "x": values_in[0::2] + 1j * values_in[1::2],
            "y": values_out[0::2] + 1j * values_out[1::2],
        })
        index += 3
    return symbols, cycles


def main():
    out_dir = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else pathlib.Path(".")
    dump = out_dir / "fft_dump.txt"
    if not dump.exists():
        print(f"FAIL check_fft: no dump at {dump}")
        return 1
    try:
        symbols, cycles = parse(dump)
    except ValueError as error:
        print(f"FAIL check_fft: {error}")
        return 1
    if not symbols:
        print("FAIL check_fft: no symbols in the dump")
        return 1

    failures = 0
    worst = {}
    worst_signal = {}
    for symbol in symbols:
        size = symbol["size"]
        reference = np.fft.fft(symbol["x"])
        measured = symbol["y"] * 2.0 ** symbol["exponent"]
        stages = size.bit_length() - 1
        scale = 2.0 ** symbol["exponent"]
        rms_ref = np.sqrt(np.mean(np.abs(reference) ** 2))
        rms_err = np.sqrt(np.mean(np.abs(measured - reference) ** 2))
        relative = rms_err / rms_ref if rms_ref > 0 else float("inf")
        peak = int(np.max(np.maximum(np.abs(symbol["y"].real), np.abs(symbol["y"].imag))))
        label = "LTS" if symbol["kind"] == 0 else f"data {symbol['number']}"
        variance = noise_bound(stages, symbol["exponent"])
        if variance is None:
            print(f"pkt {symbol['pkt']} {label}: exponent {symbol['exponent']} impossible at N {size}")
            failures += 1
            continue
        twiddle = stages * 2 * (TWIDDLE_RELATIVE * rms_ref / scale) ** 2
        bound = MARGIN * np.sqrt(variance + twiddle)
        stored_err = rms_err / scale
        ok = stored_err <= bound and peak < 32768
        worst[size] = max(worst.get(size, 0.0), relative)
        worst_signal[symbol["signal"]] = max(worst_signal.get(symbol["signal"], 0.0), relative)
        print(f"pkt {symbol['pkt']} {label:8s} {symbol['signal']:10s} N {size:4d} e {symbol['exponent']:2d} "
              f"peak {peak:5d} rel rms error {relative:.2e} stored rms error {stored_err:.3f} "
              f"bound {bound:.3f} LSB {'ok' if ok else 'FAIL'}")
        if not ok:
            failures += 1
    for size in sorted(worst):
        print(f"N {size}: worst relative RMS error {worst[size]:.2e}")
    for signal in sorted(worst_signal):
        print(f"{signal}: worst relative RMS error {worst_signal[signal]:.2e}")
    for size in sorted(cycles):
        print(f"N {size}: transform {cycles[size]} cycles")
    if failures:
        print(f"FAIL check_fft: {failures} of {len(symbols)} symbols above the error bound")
        return 1
    print(f"PASS check_fft: {len(symbols)} symbols")
    return 0


if __name__ == "__main__":
    sys.exit(main())
