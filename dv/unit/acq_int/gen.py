#!/usr/bin/env python3
# =============================================================================
# gen.py : integer offset search cases from numpy FFT bins
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing"))
import ofdm  # noqa: E402

SPAN = 8
CELL_UNIT = 4096
BAND_SHIFT = {0: 10, 1: 9}
RATIO = 32


def pre_pass(mode, guard, offset, rng, snr_db, slope, echo=0.0, early_offset=None):
    """Three consecutive widened pre-passes as (carrier, re, im) rows.

    The first is windowed before the fractional word reached the NCO and sees
    early_offset (offset when None). The other two see offset."""
    nu = ofdm.NU[mode]
    ng = nu // ofdm.GUARD_DIV[guard]
    count = ofdm.K[mode]
    cells = ofdm.carrier_cells(mode, 3, rng)
    stream = ofdm.modulate(mode, guard, cells)
    stream = ofdm.channel(stream, rng, echo_delay=ng // 2, echo_gain=echo, snr_db=snr_db,
                          offset=offset, nu=nu)
    scale = CELL_UNIT * np.sqrt(count) / nu
    pilots = ofdm.continual_pilots(mode)
    passes = []
    for symbol in range(3):
        start = symbol * (nu + ng) + ng
        samples = stream[start:start + nu]
        if symbol == 0 and early_offset is not None:
            samples = samples * np.exp(2j * np.pi * (early_offset - offset) * np.arange(nu) / nu)
        spectrum = np.fft.fft(samples) * scale
        # Sampling-offset model: a phase ramp across the band growing per symbol
        centred = np.arange(nu)
        centred = np.where(centred >= nu // 2, centred - nu, centred)
        spectrum = spectrum * np.exp(1j * slope * symbol * centred / (count / 2))
        rows = []
        for p in pilots:
            for m in range(-SPAN, SPAN + 1):
                index = (p + m - (count - 1) // 2) % nu
                value = spectrum[index]
                rows.append((p + m, int(np.clip(np.round(value.real), -32768, 32767)),
                             int(np.clip(np.round(value.imag), -32768, 32767))))
        passes.append(rows)
    return passes


def last_band_pair(mode, offset, rng, level=16000.0, noise=800.0):
    """Two pre-passes that correlate at m = offset only in the top sub-band."""
    pilots = ofdm.continual_pilots(mode)
    top = pilots.max() >> BAND_SHIFT[mode]
    count = len(pilots) * (2 * SPAN + 1)
    first = (rng.normal(0.0, noise, count) + 1j * rng.normal(0.0, noise, count))
    second = (rng.normal(0.0, noise, count) + 1j * rng.normal(0.0, noise, count))
    rotation = np.exp(1j * rng.uniform(-np.pi, np.pi))
    carriers = []
    for row, p in enumerate(pilots):
        for m in range(-SPAN, SPAN + 1):
            index = row * (2 * SPAN + 1) + m + SPAN
            carriers.append(p + m)
            if m == offset and (p >> BAND_SHIFT[mode]) == top:
                first[index] = level * np.exp(1j * rng.uniform(-np.pi, np.pi))
                second[index] = first[index] * rotation
    early = (rng.normal(0.0, noise, count) + 1j * rng.normal(0.0, noise, count))
    passes = []
    for values in (early, first, second):
        values = np.round(values)
        passes.append([(c, int(v.real), int(v.imag)) for c, v in zip(carriers, values)])
    return passes


def search_model(mode, passes):
    """Winner and ratio test of the search, in floating point."""
    pilots = ofdm.continual_pilots(mode)
    old = np.array([complex(re, im) for _, re, im in passes[1]])
    new = np.array([complex(re, im) for _, re, im in passes[2]])
    products = (new * np.conj(old)).reshape(len(pilots), 2 * SPAN + 1)
    bands = pilots >> BAND_SHIFT[mode]
    totals = np.zeros(2 * SPAN + 1)
    for band in np.unique(bands):
        totals += np.abs(products[bands == band].sum(axis=0))
    order = np.argsort(totals)[::-1]
    best, second = totals[order[0]], totals[order[1]]
    return int(order[0]) - SPAN, best, second


def write_case(outdir, handle, index, mode, passes, expected, fail):
    for symbol, rows in enumerate(passes):
        with open(os.path.join(outdir, f"case{index}_{symbol}.txt"), "w") as out:
            for carrier, re, im in rows:
                out.write(f"{carrier} {re} {im}\n")
    handle.write(f"{index} {mode} {len(passes[0])} {expected} {fail}\n")


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(5)
    cases = []
    for offset in (-8, -3, 0, 5, 8):
        cases.append((0, 3, offset, offset + 0.02, 20.0, 0.0, 0.5, 0, None))
    # Offsets of exactly half a spacing. The fractional word can take either
    # sign, so the residual is a whole spacing either side, and the window taken
    # before the word was applied carries the half spacing.
    for true_offset, estimate in ((3.5, 0.5), (3.5, -0.5), (-0.5, 0.5), (-0.5, -0.5)):
        residual = true_offset - estimate
        cases.append((0, 3, int(residual), residual, 25.0, 0.0, 0.0, 0, true_offset))
    # Band-wide rotation of 2.7 rad at the edges, which a coherent sum over the
    # whole band would cancel
    cases.append((1, 3, -3, -3.0, 20.0, 2.7, 0.3, 0, None))
    cases.append((1, 0, 6, 6.01, 20.0, -2.7, 0.0, 0, None))
    # Noise only, the ratio test must fail
    cases.append((0, 0, 0, 0.0, -30.0, 0.0, 0.0, 1, None))
    # Only the top sub-band correlates, so the final dump of every m must count.
    # The model's winner must pass the ratio test four times over, so that the
    # unit's rounding cannot change the result.
    top_offset = 3
    last_band = last_band_pair(0, top_offset, np.random.default_rng(11))
    found, best, second = search_model(0, last_band)
    if found != top_offset or 16 * best < 4 * RATIO * second:
        sys.exit("gen: top sub-band case has no clear winner")
    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(cases) + 1}\n")
        for index, (mode, guard, expected, offset, snr, slope, echo, fail, early) in enumerate(cases):
            passes = pre_pass(mode, guard, offset, rng, snr, slope, echo, early)
            write_case(outdir, handle, index, mode, passes, expected, fail)
        write_case(outdir, handle, len(cases), 0, last_band, found, 0)


if __name__ == "__main__":
    main()
