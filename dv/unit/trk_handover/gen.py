#!/usr/bin/env python3
# =============================================================================
# gen.py : hand-over, settling and locked window of the loop filter
# =============================================================================
import os
import sys

import numpy as np

# Gain shifts (acq kp, ki, kr, trk kp, ki, kr), threshold, count, acc_log2,
# window_log2
CFG = (2, 2, 5, 6, 8, 15, 1024, 8, 3, 6)
THRESHOLD = CFG[6]
LIMIT = 2 ** 31 - 1
RAMP_LIMIT = 2 ** 30 - 1
RAMP_WAIT = 3
ACQ_WINDOW = 2
ACQUIRE, SETTLE, LOCKED = range(3)


def scaled(error, shift):
    return 0 if shift == 15 else (error << 8) >> shift


def clamp(value, limit):
    return max(-limit, min(limit, value))


def model(rows):
    """Loop filter and detector of the tracking datasheet, sections 7.1, 7.2 and 7.8."""
    acq_kp, acq_ki, acq_kr, trk_kp, trk_ki, trk_kr, thr, count_max, acc_log2, window = CFG
    updates = ramp = integ = filt = count = settle = out = mean = 0
    state = ACQUIRE
    result = []
    for error, accumulated, hold in rows:
        if hold:
            state = ACQUIRE
            count = settle = 0
            result.append((0, integ, out, 0))
            continue
        track = state != ACQUIRE
        used = accumulated if track and acc_log2 else error
        kp, ki, kr = (trk_kp, trk_ki, trk_kr) if track else (acq_kp, acq_ki, acq_kr)
        if updates < RAMP_WAIT:
            updates += 1
        else:
            ramp = clamp(ramp + scaled(used, kr), RAMP_LIMIT)
        integ_next = clamp(integ + scaled(used, ki) + ramp, LIMIT)
        proportional = scaled(used, kp)
        filt += (used - filt) >> (window if track else ACQ_WINDOW)
        under = abs(filt) <= thr
        handover = False
        if state == ACQUIRE:
            settle = 0
            if not under:
                count = 0
            elif count + 1 >= count_max:
                count = 0
                if acc_log2:
                    state = SETTLE
                    handover = True
                else:
                    state = LOCKED
            else:
                count += 1
        elif state == SETTLE:
            count = 0
            if not under:
                state = ACQUIRE
                updates = 0
            elif settle + 1 >= 2 << acc_log2:
                state = LOCKED
            else:
                settle += 1
        else:
            count = settle = 0
            if not under:
                state = ACQUIRE
                updates = 0
        if handover:
            filt = accumulated
            ramp = 0
            integ = clamp(mean + (accumulated << 8), LIMIT)
            proportional = 0
        else:
            integ = integ_next
        out = clamp(integ + proportional, LIMIT) >> 8
        mean = mean + ((integ - mean) >> acc_log2)
        result.append((int(state == LOCKED), integ, out, used))
    return result


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(7)
    rows = []
    marks = []

    def run(count, error_spread, accumulated, hold=0):
        for value in rng.integers(-error_spread, error_spread + 1, count):
            rows.append((int(value), int(accumulated), hold))

    # Acquire on a per-symbol error that wanders, with the accumulated error
    # at its mean
    run(10, 300, 200)
    marks.append(("handover", len(rows)))
    # Settle and hold on the accumulated error while the per-symbol error
    # swings beyond the threshold
    run(60, 3000, 150)
    marks.append(("locked_step", len(rows)))
    # The accumulated error steps to twice the threshold, and while it stays
    # there every hand-over is taken back at the next update
    run(50, 300, 2 * THRESHOLD)
    run(30, 300, 0)
    # A hold, then an accumulated error over the threshold while settling
    run(3, 300, 5 * THRESHOLD, hold=1)
    marks.append(("settle_abort", len(rows)))
    run(12, 300, 0)
    run(6, 300, 20 * THRESHOLD)
    run(40, 300, -100)
    run(4, 300, 5 * THRESHOLD, hold=1)
    run(30, 300, 50)

    with open(os.path.join(outdir, "errors.txt"), "w") as handle:
        handle.write(" ".join(str(v) for v in CFG) + f" {len(rows)}\n")
        for error, accumulated, hold in rows:
            handle.write(f"{error} {accumulated} {hold}\n")
    with open(os.path.join(outdir, "model.txt"), "w") as handle:
        for row in model(rows):
            handle.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(outdir, "marks.txt"), "w") as handle:
        for name, index in marks:
            handle.write(f"{name} {index}\n")


if __name__ == "__main__":
    main()
