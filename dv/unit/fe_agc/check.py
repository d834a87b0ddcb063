#!/usr/bin/env python3
# =============================================================================
# check.py : tuner AGC power readout, loop arithmetic, lock and hold
# =============================================================================
"""Usage: check.py OUTDIR

Every window's power is recomputed from the ADC samples the testbench sent,
as 16*10*log10(2^22/mean(x^2)), and must match the readout within 1 LSB
(1/16 dB). The gain is modelled from the readout as an integrator of
(power - target)*2^-shift in 1/16 dB with 16 fraction bits, clamped to 0 to
4095, frozen while held. Lock is four windows in a row within the band, and
once locked an error within the band is not integrated. Instead the errors of
16 locked windows are summed, and the gain moves by their mean when it lies
outside half the band and the last window lies inside the band. The last
segment must have moved the gain that way.
"""

import json
import os
import sys

import numpy as np

POWER_TOLERANCE = 1
LOCK_WINDOWS = 4
SPAN_LOG2 = 4
SPAN = 2**SPAN_LOG2
FRAC = 16


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "setup.json")) as handle:
        setup = json.load(handle)
    for name in ("adc_log.txt", "window_log.txt"):
        if not os.path.exists(os.path.join(outdir, name)):
            print(f"missing {name}")
            return 1
    adc = np.loadtxt(os.path.join(outdir, "adc_log.txt"), dtype=int, ndmin=2)
    log = np.loadtxt(os.path.join(outdir, "window_log.txt"), dtype=int, ndmin=2)
    window = 2**setup["window_log2"]
    target = setup["target"]
    band = setup["lock_band"]
    shift = setup["gain_shift"]
    windows = np.cumsum(setup["windows"])
    segment_starts = [0] + [int(windows[index - 1]) for index, flush in enumerate(setup["flush"])
                            if flush]
    failed = False
    worst = 0
    state = {}
    spans_integrated = 0
    for segment, index, power, gain, lock in log:
        samples = adc[adc[:, 0] == segment][:, 1].astype(float)
        chunk = samples[index * window:(index + 1) * window]
        mean = np.mean(chunk**2)
        expected = 4095 if mean == 0 else int(np.clip(np.round(160 * np.log10(2**22 / mean)), 0, 4095))
        worst = max(worst, abs(expected - power))
        if abs(expected - power) > POWER_TOLERANCE:
            print(f"segment {segment} window {index}: power {power}, expected {expected}")
            failed = True

        if segment not in state:
            state[segment] = {"acc": setup["gain_init"] << FRAC, "count": 0,
                              "start": segment_starts[segment], "span_sum": 0, "span_count": 0}
        model = state[segment]
        absolute = model["start"] + index
        phase = int(np.searchsorted(windows, absolute, side="right"))
        error = power - target
        locked = model["count"] >= LOCK_WINDOWS
        if not setup["hold"][phase] and not (locked and abs(error) <= band):
            model["acc"] = int(np.clip(model["acc"] + ((error << FRAC) >> shift), 0, (4096 << FRAC) - 1))
        span_end = False
        if locked:
            model["span_sum"] = (0 if model["span_count"] == 0 else model["span_sum"]) + error
            span_end = model["span_count"] == SPAN - 1
            model["span_count"] = (model["span_count"] + 1) % SPAN
        else:
            model["span_count"] = 0
        if (span_end and abs(error) <= band and abs(model["span_sum"]) > (band >> 1) * SPAN
                and not setup["hold"][phase]):
            model["acc"] = int(np.clip(model["acc"] + (model["span_sum"] << (FRAC - SPAN_LOG2)),
                                       0, (4096 << FRAC) - 1))
            spans_integrated += 1
        model["count"] = model["count"] + 1 if abs(error) <= band else 0
        if gain != model["acc"] >> FRAC:
            print(f"segment {segment} window {index}: gain {gain}, expected {model['acc'] >> FRAC}")
            failed = True
        if lock != int(model["count"] >= LOCK_WINDOWS):
            print(f"segment {segment} window {index}: lock {lock}, expected {int(model['count'] >= LOCK_WINDOWS)}")
            failed = True
        model["last"] = (absolute, phase, power, gain, lock)
        if absolute == windows[phase] - 1 or absolute == windows[phase] - 2:
            print(f"METRIC phase{phase}_end_power {power}")
            print(f"METRIC phase{phase}_end_gain {gain}")
            print(f"METRIC phase{phase}_end_lock {lock}")
            if not setup["hold"][phase] and (abs(error) > band or not lock):
                print(f"phase {phase}: not settled at its end")
                failed = True

    held = log[[int(np.searchsorted(windows, segment_starts[s] + i, side="right")) == 2
                for s, i in log[:, :2]]]
    if len(held) == 0 or len(set(held[:, 3])) != 1:
        print("gain moved while held")
        failed = True
    print(f"METRIC power_worst_error_lsb {worst}")
    print(f"METRIC windows_checked {len(log)}")
    print(f"METRIC spans_integrated {spans_integrated}")
    if spans_integrated == 0:
        print("no locked span moved the gain")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
