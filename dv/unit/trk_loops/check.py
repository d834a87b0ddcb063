#!/usr/bin/env python3
# =============================================================================
# check.py : loop words and lock bits against the closed-loop model
# =============================================================================
import os
import sys

import numpy as np

NCO_TOLERANCE = 16          # NCO LSB, model against device per window
SFO_TOLERANCE = 8           # sampling word LSB
LOCK_TOLERANCE = 2          # windows
SETTLED = (120, 160)         # windows of constant offsets after convergence
NCO_BIAS_LIMIT = 16
MIN_WINDOW_SHIFT = 50       # samples the timing loop must have moved the window         # mean NCO error against the true offset, LSB
SFO_BIAS_LIMIT = 8


def first_lock(column):
    hits = np.nonzero(column)[0]
    return int(hits[0]) if len(hits) else -1


def main():
    outdir = sys.argv[1]
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=2)
    symbols = model.shape[0]
    if result.shape[0] < symbols:
        print(f"FAIL {result.shape[0]} windows recorded for {symbols}")
        sys.exit(1)
    result = result[:symbols]
    failed = False

    nco_diff = np.abs(result[:, 1] - model[:, 1])
    sfo_diff = np.abs(result[:, 2] - model[:, 2])
    print(f"METRIC nco_vs_model_max_lsb {nco_diff.max()}")
    print(f"METRIC sfo_vs_model_max_lsb {sfo_diff.max()}")
    if nco_diff.max() > NCO_TOLERANCE:
        window = int(np.argmax(nco_diff))
        print(f"FAIL NCO word {result[window, 1]} against model {model[window, 1]} "
              f"in window {window}")
        failed = True
    if sfo_diff.max() > SFO_TOLERANCE:
        window = int(np.argmax(sfo_diff))
        print(f"FAIL sampling word {result[window, 2]} against model {model[window, 2]} "
              f"in window {window}")
        failed = True

    for name, column in (("carrier", 3), ("sampling", 4)):
        seen = first_lock(result[:, column])
        expected = first_lock(model[:, column])
        print(f"METRIC {name}_lock_window {seen} model {expected}")
        if seen < 0 or expected < 0 or abs(seen - expected) > LOCK_TOLERANCE:
            print(f"FAIL {name} lock in window {seen}, model {expected}")
            failed = True
        if seen >= 0 and not np.all(result[seen:, column] == 1):
            print(f"FAIL {name} lock dropped after window {seen}")
            failed = True

    # Convergence to the true offsets while they are constant
    begin, end = SETTLED
    nco_bias = np.mean(result[begin:end, 1] - model[begin:end, 5])
    sfo_bias = np.mean(result[begin:end, 2] - model[begin:end, 6])
    nco_rms = np.sqrt(np.mean((result[begin:end, 1] - model[begin:end, 5]) ** 2))
    sfo_rms = np.sqrt(np.mean((result[begin:end, 2] - model[begin:end, 6]) ** 2))
    print(f"METRIC nco_bias_lsb {nco_bias:.2f} rms {nco_rms:.2f}")
    print(f"METRIC sfo_bias_lsb {sfo_bias:.2f} rms {sfo_rms:.2f}")
    if abs(nco_bias) > NCO_BIAS_LIMIT or abs(sfo_bias) > SFO_BIAS_LIMIT:
        print("FAIL words do not settle on the true offsets")
        failed = True
    # The window must really have moved while the words followed the model
    with open(os.path.join(outdir, "scenario.txt")) as handle:
        nu = 8192 if handle.readline().split()[0] == "1" else 2048
    shifts = (result[:, 7] + nu // 2) % nu - nu // 2
    print(f"METRIC window_shift_final {shifts[-1]} moves {np.count_nonzero(np.diff(shifts))}")
    if abs(shifts[-1]) < MIN_WINDOW_SHIFT:
        print(f"FAIL the window moved only {shifts[-1]} samples")
        failed = True
    # Tracking lag at the end of the ramps
    print(f"METRIC nco_ramp_lag_lsb {np.mean(result[-20:, 1] - model[-20:, 5]):.1f}")
    print(f"METRIC sfo_ramp_lag_lsb {np.mean(result[-20:, 2] - model[-20:, 6]):.1f}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
