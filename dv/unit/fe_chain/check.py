#!/usr/bin/env python3
# =============================================================================
# check.py : front-end chain noise, mirror, image and flatness check
# =============================================================================
"""Usage: check.py OUTDIR

The capture is 2048 baseband samples, so each FFT bin is one 2K carrier.
Noise is in dB against a unit data cell, taken as the total tone power spread
over the K = 1705 carriers of a fully loaded symbol. The ADC share of the
noise (rounding and dither, white over the ADC band) is computed from the
stimulus and taken off in power to give the share of the chain itself.
"""

import json
import os
import sys

import numpy as np

NU = 2048
K = 1705
FS_ADC = 256 / 7
HALF_BAND = 852                   # occupied carriers either side of the centre
FLAT_BAND = 868                   # flatness band, K/2 + 16
NOISE_LIMIT_DB = -60.0            # mix, half-band, Farrow and channel filter
MIRROR_LIMIT_DB = -70.0
IMAGE_LIMIT_DB = -60.0
FLATNESS_LIMIT_DB = 0.05
DC_MARGIN_DB = 10.0               # DC alias at most this far above the noise
DC_CARRIER = 819.2                # ADC DC after the 5 MHz Farrow
STOP_LIMIT_DB = -60.0             # fold of the tone beyond the band edge
RMS_LIMIT_DB = 0.2                # in-band gain against its target
BB_STEP = 8                       # output LSBs per bb_target step
BANDWIDTH_MHZ = [8, 7, 6, 5]


def db(value):
    return 10 * np.log10(value)


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "cases.json")) as handle:
        setup = json.load(handle)
    length = setup["length"]
    path = os.path.join(outdir, "bb_out.txt")
    if not os.path.exists(path):
        print("missing bb_out.txt")
        return 1
    data = np.loadtxt(path, dtype=int, ndmin=2)
    failed = False
    carriers = np.arange(-NU // 2, NU // 2)
    adc_noise = 1 / 12 + setup["dither"]**2
    for index, case in enumerate(setup["cases"]):
        rows = data[data[:, 0] == index]
        if not case["tones"]:
            name = f"case{index}_silence_after_{'reset' if case['reset'] else 'flush'}"
            nonzero = int(np.count_nonzero(rows[:, 1:])) if len(rows) else -1
            print(f"METRIC {name}_nonzero_samples {nonzero}")
            if len(rows) == 0 or nonzero != 0:
                print(f"{name}: output not silent")
                failed = True
            continue
        name = f"case{index}_{BANDWIDTH_MHZ[case['bandwidth']]}mhz_sfo{case['sfo']:+d}"
        if len(case["tones"]) < 10:
            name += "_sparse"
        if case["shift"]:
            name += f"_nco{case['shift']:+d}"
        if case["dc"]:
            name += "_dc"
        if case["interferer"]:
            name += "_stop"
        if len(rows) != length:
            print(f"{name}: {len(rows)} samples, expected {length}")
            failed = True
            continue
        tones = np.array(case["tones"]) + case["shift"]
        samples = rows[:, 1] + 1j * rows[:, 2]
        spectrum = np.fft.fftshift(np.fft.fft(samples) / length)
        power = np.abs(spectrum)**2
        tone_bin = np.isin(carriers, tones)
        mirror_bin = np.isin(carriers, -tones)
        occupied = np.abs(carriers - case["shift"]) <= HALF_BAND
        empty = occupied & ~tone_bin
        unit_cell = power[tone_bin].sum() / K
        tone_power = power[tone_bin]

        fs_bb = 64 / 7 * (8 - case["bandwidth"]) / 8
        adc_db = db(adc_noise * (K / NU) * fs_bb / (FS_ADC / 2) / setup["adc_rms"]**2)
        noise_db = db(power[empty].mean() / unit_cell)
        chain = 10**(noise_db / 10) - 10**(adc_db / 10)
        chain_db = db(chain) if chain > 0 else -99.0
        mirror_mean_db = db(np.mean(power[mirror_bin] / tone_power[::-1]))
        mirror_max_db = db(np.max(power[mirror_bin] / tone_power[::-1]))
        spur_db = db(power[empty].max() / tone_power.mean())
        flat = np.abs(carriers[tone_bin] - case["shift"]) <= FLAT_BAND
        level = db(tone_power[flat])
        flatness = level.max() - level.min()

        rms_db = 20 * np.log10(np.sqrt(np.mean(np.abs(samples)**2)) / (BB_STEP * setup["bb_target"]))
        print(f"METRIC {name}_rms_error_db {rms_db:.3f}")
        print(f"METRIC {name}_noise_total_db {noise_db:.2f}")
        print(f"METRIC {name}_noise_adc_db {adc_db:.2f}")
        print(f"METRIC {name}_noise_chain_db {chain_db:.2f}")
        print(f"METRIC {name}_mirror_mean_db {mirror_mean_db:.2f}")
        print(f"METRIC {name}_mirror_max_db {mirror_max_db:.2f}")
        print(f"METRIC {name}_image_max_dbc {spur_db:.2f}")
        print(f"METRIC {name}_flatness_db {flatness:.4f}")
        checks = [
            (chain_db <= NOISE_LIMIT_DB, "chain noise"),
            (mirror_mean_db <= MIRROR_LIMIT_DB, "mirror"),
            (flatness <= FLATNESS_LIMIT_DB, "flatness"),
            (abs(rms_db) <= RMS_LIMIT_DB, "output RMS"),
        ]
        if len(tones) < 10:
            # single lines are resolved only against the sparse set
            checks.append((mirror_max_db <= MIRROR_LIMIT_DB, "mirror line"))
            checks.append((spur_db <= IMAGE_LIMIT_DB, "image line"))
        if case["interferer"]:
            fold = setup["interferer"] - NU + case["shift"]
            stop_db = db(power[carriers == fold][0] / tone_power.mean())
            print(f"METRIC {name}_stopband_fold_db {stop_db:.2f}")
            checks.append((stop_db <= STOP_LIMIT_DB, "stopband fold"))
        if case["dc"]:
            # take the tones out first, because their leakage onto an
            # off-grid frequency would hide the alias
            n = np.arange(length)
            rest = np.fft.fft(samples)
            rest[np.isin(np.fft.fftfreq(length, 1 / length).astype(int), tones)] = 0
            alias = np.mean(np.fft.ifft(rest) * np.exp(-2j * np.pi * DC_CARRIER * n / NU))
            dc_db = db(np.abs(alias)**2 / unit_cell)
            print(f"METRIC {name}_tone_near_819_db {dc_db:.2f}")
            checks.append((dc_db <= noise_db + DC_MARGIN_DB, "DC alias"))
        for passed, what in checks:
            if not passed:
                print(f"{name}: {what} out of limit")
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
