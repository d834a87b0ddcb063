#!/usr/bin/env python3
# =============================================================================
# gen.py : multi-tone IF stimulus for the front-end chain test
# =============================================================================
"""Usage: gen.py OUTDIR

Each case is a comb of equal tones on the 2K carrier grid of the programmed
bandwidth, placed so that they land exactly on the grid at the output. The
dense comb sits on carriers 7 modulo 38 plus +866, so no tone meets the
mirror of another and the empty carriers in between measure noise, images
and mirror. Four more dense cases also carry one tone of the same level beyond the
band edge, at 0.6 fs_bb, whose fold measures the stopband. The sparse set of four tones puts each tone 21 dB above the
dense comb, which resolves single mirror and image lines. Gaussian dither of
0.5 LSB before the ADC rounding keeps the quantization error white, because
a periodic comb would otherwise fold its quantization error onto a few
carriers.
"""

import json
import os
import sys

import numpy as np

FS_ADC = 256e6 / 7
FS_HALF = FS_ADC / 2
NU = 2048
SFO_100PPM = 1678                 # 100 ppm in 2^-24 steps
ADC_RMS = 512.0                   # -12 dB below full scale
SKIP = 6144                       # baseband samples before capture
LENGTH = 2048                     # captured baseband samples
MARGIN = 400                      # extra baseband samples of stimulus
BB_TARGET = 256                   # output RMS of 2048 LSB
SILENCE = 256                     # baseband samples of a silent case

DITHER = 0.5
DENSE = sorted(set(range(-867, 868, 38)) | {866})
SPARSE = [-601, -37, 300, 850]
INTERFERER = 1229                 # 0.6 fs_bb, folds onto carrier -819


def fs_bb(code):
    return 64e6 / 7 * (8 - code) / 8


def make_case(code, sfo, dc_offset, tones, interferer, seed):
    step = 8 / (8 - code) * (1 - sfo * 2.0**-24)
    rate = FS_HALF / step / 2             # output baseband rate with the trim
    clocks = 36 * 8 / (8 - code) * step
    adc_count = int((SKIP + LENGTH + MARGIN) * clocks / 9)
    n = np.arange(adc_count)
    t = n / FS_ADC
    m = len(tones)
    if m == 0:
        return np.zeros(int(SILENCE * clocks / 9), dtype=int), 0
    amplitude = ADC_RMS * np.sqrt(2 / m)
    # Newman phases keep the crest factor low
    rng = np.random.default_rng(seed)
    phases = np.pi * np.arange(m)**2 / m + 2 * np.pi * rng.random()
    signal = np.zeros(adc_count, complex)
    for k, phase in zip(tones, phases):
        signal += amplitude * np.exp(1j * (2 * np.pi * k * rate / NU * t + phase))
    if interferer:
        signal += amplitude * np.exp(2j * np.pi * INTERFERER * rate / NU * t)
    real = np.real(signal * np.exp(1j * np.pi / 2 * n)) + dc_offset
    real += rng.normal(0, DITHER, adc_count)
    adc = np.clip(np.round(real), -2048, 2047).astype(int)
    clipped = int(np.sum(np.abs(real) > 2047))
    return adc, clipped


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    cases = []
    base = {"dc": 0.0, "tones": DENSE, "nco_word": 0, "nco_mode": 0, "shift": 0,
            "interferer": False, "reset": 0}
    for code in range(4):
        for sfo in (0, SFO_100PPM, -SFO_100PPM):
            cases.append(dict(base, bandwidth=code, sfo=sfo))
    for code, sfo in ((0, SFO_100PPM), (1, -SFO_100PPM), (2, SFO_100PPM), (3, -SFO_100PPM)):
        cases.append(dict(base, bandwidth=code, sfo=sfo, tones=SPARSE))
    for code in range(4):
        cases.append(dict(base, bandwidth=code, sfo=0, interferer=True))
    # NCO shift of +3 carriers, once as a 2K word and once as an 8K word
    cases.append(dict(base, bandwidth=0, sfo=0, nco_word=3 << 16, nco_mode=0, shift=3))
    cases.append(dict(base, bandwidth=2, sfo=0, nco_word=-(12 << 16), nco_mode=1, shift=-3))
    # 5 MHz with a DC offset of 5 LSB on the ADC
    cases.append(dict(base, bandwidth=3, sfo=0, dc=5.0))
    # Silence after a flush and after a reset in mid-traffic, so any state
    # left from the loud case before would show at the output
    cases.append(dict(base, bandwidth=3, sfo=0, tones=[]))
    cases.append(dict(base, bandwidth=0, sfo=SFO_100PPM))
    cases.append(dict(base, bandwidth=0, sfo=0, tones=[], reset=1))
    with open(os.path.join(outdir, "config.txt"), "w") as config, \
            open(os.path.join(outdir, "adc.txt"), "w") as adc_file:
        config.write(f"{len(cases)}\n")
        for index, case in enumerate(cases):
            adc, clipped = make_case(case["bandwidth"], case["sfo"], case["dc"], case["tones"],
                                     case["interferer"], index)
            if clipped:
                print(f"case {index}: {clipped} samples clip", file=sys.stderr)
                return 1
            case["adc_count"] = len(adc)
            skip, length = (0, SILENCE - 8) if not case["tones"] else (SKIP, LENGTH)
            config.write(f"{case['bandwidth']} {case['sfo']} {case['nco_word']} {case['nco_mode']}"
                         f" 10 {BB_TARGET} {len(adc)} {skip} {length} {case['reset']}\n")
            adc_file.write("\n".join(str(v) for v in adc) + "\n")
    with open(os.path.join(outdir, "cases.json"), "w") as out:
        json.dump({"cases": cases, "adc_rms": ADC_RMS, "dither": DITHER, "length": LENGTH,
                   "bb_target": BB_TARGET, "interferer": INTERFERER}, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
