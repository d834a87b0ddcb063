#!/usr/bin/env python3
# =============================================================================
# gen.py : 8K guard 1/32 IF stimulus with a sampling offset
# =============================================================================
"""Usage: gen.py OUTDIR

Writes one real IF stream per sampling offset and runs.txt, which lists for
each run the offset in ppm, the Farrow trim word, the stream file and its
length in ADC samples. Every stream runs twice, once with the trim word of a
settled sampling loop and once with the word of the tracking unit alone,
which is 0 in this release.
"""

import os
import sys

import numpy as np
from scipy import signal

NU = 8192
NG = NU // 32
K = 6817
CENTRE = (K - 1) // 2
SYMBOLS = 35
LEAD = 3001                      # baseband samples cut from the first symbol
OFFSETS_PPM = (100, -100)
ADC_RMS = 400.0
ADC_MAX = 2047
ADC_MIN = -2048
DITHER = 0.5
RESAMPLE_TAPS = 64               # per phase, input-rate taps
RESAMPLE_BETA = 10.0
MILLION = 1_000_000


def qam64(rng, shape):
    levels = np.array([-7.0, -5.0, -3.0, -1.0, 1.0, 3.0, 5.0, 7.0])
    points = rng.choice(levels, shape) + 1j * rng.choice(levels, shape)
    return points / np.sqrt(42.0)


def baseband(rng):
    bins = (np.arange(K) - CENTRE) % NU
    out = []
    for _ in range(SYMBOLS):
        spectrum = np.zeros(NU, dtype=complex)
        spectrum[bins] = qam64(rng, K)
        body = np.fft.ifft(spectrum) * NU / np.sqrt(K)
        out.append(np.concatenate([body[-NG:], body]))
    return np.concatenate(out)[LEAD:]


def adc_stream(base, ppm, rng):
    # ADC sample n sits at n / (4 (1 + ppm 10^-6)) transmitter baseband samples
    up = 4 * (MILLION + ppm)
    down = MILLION
    common = np.gcd(up, down)
    up //= common
    down //= common
    taps = signal.firwin(RESAMPLE_TAPS * up + 1, 1.0 / up, window=("kaiser", RESAMPLE_BETA))
    fine = signal.resample_poly(base, up, down, window=taps)
    n = np.arange(len(fine))
    real = np.real(fine * np.exp(0.5j * np.pi * n))
    real *= ADC_RMS / np.sqrt(np.mean(real**2))
    real += rng.normal(0.0, DITHER, len(real))
    return np.clip(np.round(real), ADC_MIN, ADC_MAX).astype(int)


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(7)
    base = baseband(rng)
    rows = []
    for ppm in OFFSETS_PPM:
        adc = adc_stream(base, ppm, rng)
        # Drop the filter tail, where the stream fades out
        adc = adc[:4 * (len(base) - RESAMPLE_TAPS)]
        name = f"adc_{'p' if ppm > 0 else 'm'}{abs(ppm)}.txt"
        np.savetxt(os.path.join(outdir, name), adc, fmt="%d")
        trim = -int(round(ppm * 1e-6 * 2**24))
        rows.append(f"{ppm} {trim} {name} {len(adc)}")
        rows.append(f"{ppm} 0 {name} {len(adc)}")
    with open(os.path.join(outdir, "runs.txt"), "w") as handle:
        handle.write(f"{len(rows)}\n")
        handle.write("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
