#!/usr/bin/env python3
# =============================================================================
# gen.py : multipath streams for the correlator centroid
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing"))
import ofdm  # noqa: E402

RMS = 2048.0
READ_LOG2 = 5
REPORTS = 3
SNR_DB = 25.0

# Static channels as (delay in samples, gain), 2K guard 1/4
CASES = [
    dict(name="first_-6dB_250", start=300, paths=[(0, 0.5), (250, 1.0j)]),
    dict(name="three_equal", start=1234, paths=[(0, 1.0), (250, 1.0j), (500, -1.0)]),
    dict(name="spread_ng", start=2000, paths=[(0, 1.0), (512, np.exp(1j))]),
]

# Single taps through the centroid unit alone, 8K guard 1/4, as (window shift
# modulo Nu, delay after the origin). A shift above Nu/2 is a move earlier.
NU_8K = 8192
DIRECT_SYMBOLS = 8
DIRECT = [(100, 618), (8000, 618), (4000, 40)]


def direct_expected(shift, delay):
    signed_shift = shift - NU_8K if shift > NU_8K // 2 else shift
    return signed_shift + delay


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(29)
    mode, guard = 0, 3
    nu = ofdm.NU[mode]
    ng = nu // ofdm.GUARD_DIV[guard]
    period = nu + ng
    rows = []
    for index, case in enumerate(CASES):
        symbols = 12 + (REPORTS + 1) * (1 << READ_LOG2)
        clean = ofdm.modulate(mode, guard, ofdm.carrier_cells(mode, symbols, rng))
        signal = np.zeros(len(clean), dtype=complex)
        for delay, gain in case["paths"]:
            signal[delay:] += gain * clean[:len(clean) - delay]
        power = np.mean(np.abs(signal) ** 2)
        sigma = np.sqrt(power / 10 ** (SNR_DB / 10) / 2)
        signal += sigma * (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal)))
        signal = signal[case["start"]:]
        re, im = ofdm.quantize(signal, RMS)
        ofdm.write_samples(os.path.join(outdir, f"case{index}.hex"), re, im)
        # Useful start of the direct path and power-weighted mean delay
        true_start = (ng - case["start"]) % period
        weights = np.array([abs(g) ** 2 for _, g in case["paths"]])
        delays = np.array([d for d, _ in case["paths"]], dtype=float)
        mean = float(np.sum(weights * delays) / np.sum(weights))
        rows.append((index, len(re), true_start, mean, case["name"]))
    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(rows)} {READ_LOG2}\n")
        for index, length, true_start, _, _ in rows:
            handle.write(f"{index} {length}\n")
    with open(os.path.join(outdir, "expect.txt"), "w") as handle:
        for index, length, true_start, mean, name in rows:
            handle.write(f"{name} {true_start} {mean:.3f} {period} {ng} {REPORTS}\n")
    with open(os.path.join(outdir, "direct.txt"), "w") as handle:
        handle.write(f"{len(DIRECT)}\n")
        for shift, delay in DIRECT:
            handle.write(f"{shift} {delay} {DIRECT_SYMBOLS}\n")
    with open(os.path.join(outdir, "direct_expect.txt"), "w") as handle:
        for shift, delay in DIRECT:
            handle.write(f"{shift} {delay} {direct_expected(shift, delay)}\n")


if __name__ == "__main__":
    main()
