#!/usr/bin/env python3
# =============================================================================
# gen.py : loop re-acquisition and fit wait after a reading move
# =============================================================================
import os
import sys

import numpy as np

# Gain shifts (acq kp, ki, kr, trk kp, ki, kr), threshold, count, acc_log2,
# window_log2
CFG = (2, 2, 5, 4, 5, 10, 1024, 6, 0, 4)
LIMIT = 2 ** 31 - 1
RAMP_LIMIT = 2 ** 30 - 1
RAMP_WAIT = 3
ACQ_WINDOW = 2
REACQUIRE_SETTLE = 7
FIT_PROFILES = 4


def scaled(error, shift):
    return 0 if shift == 15 else (error << 8) >> shift


def clamp(value, limit):
    return max(-limit, min(limit, value))


def model(rows):
    """Loop filter and detector of the tracking datasheet, sections 7.1 and
    7.2, with the re-acquisition of section 7.9 and its report after the
    update of a row that carries one."""
    acq_kp, acq_ki, acq_kr, trk_kp, trk_ki, trk_kr, thr, count_max, _, window = CFG
    updates = ramp = integ = filt = count = reacquire = busy = 0
    locked = False
    result = []
    for error, event, _ in rows:
        fast = not locked or reacquire > 0
        kp, ki = (acq_kp, acq_ki) if fast else (trk_kp, trk_ki)
        kr = trk_kr if locked else acq_kr
        if reacquire:
            reacquire -= 1
        if busy:
            busy -= 1
        if updates < RAMP_WAIT:
            updates += 1
        else:
            ramp = clamp(ramp + scaled(error, kr), RAMP_LIMIT)
        integ = clamp(integ + scaled(error, ki) + ramp, LIMIT)
        out = clamp(integ + scaled(error, kp), LIMIT) >> 8
        filt += (error - filt) >> (window if locked else ACQ_WINDOW)
        under = abs(filt) <= thr
        if not locked:
            if not under:
                count = 0
            elif count + 1 >= count_max:
                count = 0
                locked = True
            else:
                count += 1
        elif not under:
            locked = False
            updates = 0
        if event:
            reacquire = count_max
            busy = count_max + REACQUIRE_SETTLE
            ramp = 0
        result.append((int(locked), integ, out, int(fast), int(busy > 0)))
    return result


def fit_model(slots):
    """Wait of section 7.9 for the guard fit to fall and rise after a move.
    Rows are the re-acquisitions started in a slot and the report of the
    wait at its end."""
    armed = fallen = False
    profiles = 0
    result = []
    for move, clear, fit, profile in slots:
        started = 0
        if clear:
            armed = fallen = False
        if move:
            armed, fallen, profiles = True, False, 0
        if armed and not fit:
            fallen = True
        if armed and fallen and fit:
            started = 1
            armed = fallen = False
        if armed and not fallen and profile:
            profiles += 1
            if profiles == FIT_PROFILES:
                armed = False
        result.append((started, int(armed and fallen)))
    return result


def fit_slots():
    """Slots of (move, clear, fit, profile)."""
    slots = []

    def profiles(fits):
        slots.extend([0, 0, fit, 1] for fit in fits)

    def idle(count):
        slots.extend([0, 0, 1, 0] for _ in range(count))

    def move():
        slots.append([1, 0, 1, 0])

    # Fall at the first profile after the move and rise two profiles later
    idle(3)
    move()
    profiles([0, 0, 1, 1, 1])
    # A fit held through four profiles ends the wait, and a later fall and
    # rise starts nothing
    move()
    profiles([1, 1, 1, 1, 1])
    profiles([0, 0, 1, 1])
    # A fall at the fourth profile is still in time
    move()
    profiles([1, 1, 1, 0, 1])
    # A move while the fit is low, and a fall that lasts many profiles
    profiles([0])
    move()
    slots[-1][2] = 0
    profiles([0] * 9 + [1])
    # A second move starts the count again
    move()
    profiles([1, 1])
    move()
    profiles([1, 1, 1, 0, 0, 1])
    # Slots without a profile, as under a fade hold, do not count
    move()
    profiles([1, 1])
    idle(12)
    profiles([1, 0, 1])
    # A clear cancels the wait before and after the fall
    move()
    profiles([1])
    slots.append([0, 1, 1, 0])
    profiles([0, 1])
    move()
    profiles([0, 0])
    slots.append([0, 1, 0, 0])
    profiles([0, 1, 1])
    return slots


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(11)
    rows = []

    def run(count, mean, spread):
        for value in rng.integers(mean - spread, mean + spread + 1, count):
            rows.append([int(value), 0, 0])

    def event(delay):
        rows[-1][1] = 1
        rows[-1][2] = delay

    # A re-acquisition while still acquiring changes nothing
    run(3, 600, 200)
    event(5)
    # Lock, then a walk on the errors of a wrong reading under the tracking
    # gains, and a re-acquisition given while its update is in the pipeline
    run(30, 0, 250)
    run(30, -500, 400)
    event(1)
    run(25, 0, 250)
    # One given with the error of the update, and another before the count
    # has run out, which starts it again
    run(20, 300, 250)
    event(0)
    run(3, 0, 250)
    event(12)
    run(20, 0, 250)
    # A step that clears lock during a re-acquisition
    event(4)
    run(2, 0, 250)
    run(10, 6000, 100)
    run(30, 0, 250)

    with open(os.path.join(outdir, "errors.txt"), "w") as handle:
        handle.write(" ".join(str(v) for v in CFG) + f" {len(rows)}\n")
        for error, kind, delay in rows:
            handle.write(f"{error} {kind} {delay}\n")
    with open(os.path.join(outdir, "model.txt"), "w") as handle:
        for row in model(rows):
            handle.write(" ".join(str(v) for v in row) + "\n")

    slots = fit_slots()
    with open(os.path.join(outdir, "fit.txt"), "w") as handle:
        handle.write(f"{len(slots)}\n")
        for slot in slots:
            handle.write(" ".join(str(v) for v in slot) + "\n")
    with open(os.path.join(outdir, "fit_model.txt"), "w") as handle:
        for row in fit_model(slots):
            handle.write(" ".join(str(v) for v in row) + "\n")


if __name__ == "__main__":
    main()
