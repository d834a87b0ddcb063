#!/usr/bin/env python3
# =============================================================================
# gen.py : pilot products of signal and noise passes for the fade test
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing"))
import ofdm  # noqa: E402

CELL_UNIT = 4096
COHERENCE_SHIFT = 1
# name, mode, guard, passes, signal, pilot SNR in dB, sampling offset,
# Doppler in symbol rates (classical spectrum, two paths)
CASES = (
    ("noise_2k", 0, 3, 1500, False, 0.0, 0.0, 0.0),
    ("noise_8k", 1, 3, 300, False, 0.0, 0.0, 0.0),
    ("signal_2k_5db", 0, 3, 200, True, 5.0, 0.0, 0.0),
    ("signal_2k_doppler", 0, 3, 200, True, 30.0, 0.0, 0.125),
    ("signal_8k_100ppm", 1, 3, 100, True, 20.0, 100e-6, 0.0),
    ("signal_8k_100ppm_5db", 1, 3, 100, True, 5.0, 100e-6, 0.0),
)


def rough(re, im):
    a = np.abs(re)
    b = np.abs(im)
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def decide(products, centred):
    """Half-band coherence rule of the tracking datasheet, bit for bit."""
    re = products.real.astype(np.int64)
    im = products.imag.astype(np.int64)
    spread = int(np.sum(rough(re, im))) >> COHERENCE_SHIFT
    upper = centred >= 0
    coherent = 0
    for half in (upper, ~upper):
        coherent += int(rough(np.array([np.sum(re[half])]), np.array([np.sum(im[half])]))[0])
    return int(coherent >= spread), coherent, spread


def rayleigh(rng, doppler, symbols, paths, count):
    """Per-path gains over symbols from a sum of sinusoids."""
    gains = np.zeros((symbols, paths), dtype=complex)
    time = np.arange(symbols)
    for path in range(paths):
        alpha = rng.uniform(-np.pi, np.pi, count)
        phase = rng.uniform(-np.pi, np.pi, count)
        gains[:, path] = np.sum(np.exp(1j * (2 * np.pi * doppler * np.cos(alpha)[None, :] *
                                             time[:, None] + phase[None, :])), axis=1)
    return gains / np.sqrt(count * paths)


def case_passes(rng, mode, guard, passes, signal, snr_db, ppm, doppler):
    nu = ofdm.NU[mode]
    ng = nu // ofdm.GUARD_DIV[guard]
    centre = (ofdm.K[mode] - 1) // 2
    centred = ofdm.continual_pilots(mode) - centre
    amplitude = CELL_UNIT * ofdm.PILOT_BOOST
    sigma = amplitude * 10 ** (-snr_db / 20) / np.sqrt(2) if signal else CELL_UNIT / np.sqrt(2)
    delays = np.array([0.0, 250.0])
    if doppler > 0:
        gains = rayleigh(rng, doppler, passes + 1, len(delays), 16)
    else:
        gains = np.ones((passes + 1, 1)) * np.exp(1j * rng.uniform(-np.pi, np.pi))
        delays = delays[:1]
    rows = []
    previous = None
    for s in range(passes + 1):
        channel = np.sum(gains[s][None, :] * np.exp(-2j * np.pi * centred[:, None] *
                                                    delays[None, :] / nu), axis=1)
        turn = 2 * np.pi * centred * ppm * (nu + ng) / nu * s
        values = amplitude * channel * np.exp(1j * turn) if signal else 0
        values = values + sigma * (rng.standard_normal(len(centred)) +
                                   1j * rng.standard_normal(len(centred)))
        values = np.clip(np.round(values.real), -32768, 32767) + \
            1j * np.clip(np.round(values.imag), -32768, 32767)
        if previous is not None:
            new_re, new_im = values.real.astype(np.int64), values.imag.astype(np.int64)
            old_re, old_im = previous.real.astype(np.int64), previous.imag.astype(np.int64)
            # Scaled products as the rotator forms them
            cross_re = (new_re * old_re + new_im * old_im) >> 8
            cross_im = (new_im * old_re - new_re * old_im) >> 8
            rows.append(cross_re + 1j * cross_im)
        previous = values
    return centred, rows


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(17)
    with open(os.path.join(outdir, "passes.txt"), "w") as stream, \
            open(os.path.join(outdir, "model.txt"), "w") as model:
        total = sum(case[3] for case in CASES)
        stream.write(f"{total}\n")
        for number, (name, mode, guard, passes, signal, snr_db, ppm, doppler) in enumerate(CASES):
            centred, rows = case_passes(rng, mode, guard, passes, signal, snr_db, ppm, doppler)
            for products in rows:
                stream.write(f"{len(centred)}\n")
                for index, value in zip(centred, products):
                    stream.write(f"{index} {int(value.real)} {int(value.imag)}\n")
                decision, coherent, spread = decide(products, centred)
                model.write(f"{number} {int(signal)} {decision} {coherent} {spread}\n")


if __name__ == "__main__":
    main()
