#!/usr/bin/env python3
# =============================================================================
# gen.py : error sequences for the loop filter and lock detector
# =============================================================================
import os
import sys

import numpy as np

# Gain shifts (acq kp, ki, kr, trk kp, ki, kr), threshold, count
CFG = (2, 2, 5, 3, 4, 7, 512, 8)
THRESHOLD = CFG[6]
LIMIT = 2 ** 31 - 1
RAMP_LIMIT = 2 ** 30 - 1
RAMP_WAIT = 3


def scaled(error, shift):
    return 0 if shift == 15 else (error << 8) >> shift


def model(errors, holds):
    """PI filter and lock detector of the tracking datasheet, section 7."""
    acq_kp, acq_ki, acq_kr, trk_kp, trk_ki, trk_kr, thr, count_max = CFG
    updates = ramp = integ = filt = count = out = 0
    lock = False
    rows = []
    for error, hold in zip(errors, holds):
        # A hold takes no update and clears the lock
        if hold:
            lock = False
            count = 0
            rows.append((int(lock), filt, integ, out))
            continue
        kp, ki, kr = (trk_kp, trk_ki, trk_kr) if lock else (acq_kp, acq_ki, acq_kr)
        # No ramp term for the first updates after a start or a fall of lock
        if updates < RAMP_WAIT:
            updates += 1
        else:
            ramp = max(-RAMP_LIMIT, min(RAMP_LIMIT, ramp + scaled(error, kr)))
        integ = max(-LIMIT, min(LIMIT, integ + scaled(error, ki) + ramp))
        out = max(-LIMIT, min(LIMIT, integ + scaled(error, kp))) >> 8
        filt += (error - filt) >> 2
        if abs(filt) > thr:
            if lock:
                updates = 0
            lock = False
            count = 0
        elif not lock:
            count += 1
            if count >= count_max:
                lock = True
                count = 0
        rows.append((int(lock), filt, integ, out))
    return rows


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(5)
    errors = []
    marks = []

    def noise(count, spread):
        errors.extend(int(v) for v in rng.integers(-spread, spread + 1, count))

    # Lock on small errors, then a step to exactly twice the threshold
    noise(20, THRESHOLD // 4)
    marks.append(("step_2thr", len(errors)))
    errors.extend([2 * THRESHOLD] * 6)
    # Relock, then one update just over the threshold between small ones
    noise(20, THRESHOLD // 8)
    errors.extend([THRESHOLD // 2] * 20)
    marks.append(("single", len(errors)))
    errors.extend([4 * THRESHOLD + 16] + [0] * 20)
    # Filter held near -thr, then a step of +2 thr: the worst start
    errors.extend([-THRESHOLD - 170] * 3 + [-THRESHOLD + 64] * 12)
    marks.append(("step_from_minus", len(errors)))
    errors.extend([2 * THRESHOLD] * 6)
    # Negative step from lock
    noise(24, THRESHOLD // 4)
    marks.append(("step_negative", len(errors)))
    errors.extend([-2 * THRESHOLD - 1] * 6)
    noise(24, THRESHOLD // 4)
    holds = [0] * len(errors)
    # A hold while locked, with errors that must not reach the filter
    marks.append(("hold", len(errors)))
    errors.extend([3 * THRESHOLD] * 5)
    holds.extend([1] * 5)
    noise(24, THRESHOLD // 4)
    holds.extend([0] * (len(errors) - len(holds)))

    with open(os.path.join(outdir, "errors.txt"), "w") as handle:
        handle.write(" ".join(str(v) for v in CFG) + f" {len(errors)}\n")
        for error, hold in zip(errors, holds):
            handle.write(f"{error} {hold}\n")
    with open(os.path.join(outdir, "model.txt"), "w") as handle:
        for row in model(errors, holds):
            handle.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(outdir, "marks.txt"), "w") as handle:
        for name, index in marks:
            handle.write(f"{name} {index}\n")


if __name__ == "__main__":
    main()
