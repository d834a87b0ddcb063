#!/usr/bin/env python3
# =============================================================================
# check.py : profile outputs against the model and against the channel
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen  # noqa: E402
from profile_model import GUARD_DIV, NU  # noqa: E402

SPAN_TOLERANCE = 2          # samples
CENTRE_TOLERANCE = 2        # samples, against Ng/2 once the window has followed
SWITCH_PROFILES = 4         # profiles from a switch to an extent holding both paths
ANCHOR_TOLERANCE = 9        # thirds, anchor against the path it should sit on
SETTLED = 10                # last profiles of a scenario checked against the channel
FIT_INSIDE = 0.0            # samples outside the guard span that still must fit
FIT_OUTSIDE = 4.0           # samples outside the guard span that must not fit
FADE_WALK = 2               # samples the window may move while a path fades


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def compare(number, expected, seen):
    """Range start and usable on every profile, the rest where usable"""
    if len(seen) != len(expected):
        return [f"{len(seen)} profiles recorded for {len(expected)}"]
    for index, (model, row) in enumerate(zip(expected, seen)):
        values = [row[1], row[2], row[10]]
        if model[1]:
            values += [row[3], row[4], signed(row[5], 20), signed(row[6], 14), row[7] & 0x1FFF,
                       signed(row[8], 17), signed(row[9], 17)]
        if values != model:
            return [f"profile {index}: {values} against model {model}"]
    return []


def signed_window(shift, nu):
    return shift - nu if shift >= nu // 2 else shift


def physical(shift, start, nu):
    """Range start in the frame of the taps, independent of W"""
    return (start - 3 * shift) % nu


def guard_fit_against_channel(scenario, seen, shifts, tally):
    """Fit flag of every usable profile against the path delays in the
    frame of its window, taken from the stimulus alone"""
    nu = NU[scenario["mode"]]
    ng = nu // GUARD_DIV[scenario["guard"]]
    faults = []
    for index, (row, shift, profile) in enumerate(zip(seen, shifts,
                                                      gen.profiles_of(scenario))):
        if row[2] != 1:
            continue
        window = shift - nu if shift >= nu // 2 else shift
        outside = max(max(-(delay + window), delay + window - ng, 0.0)
                      for delay, _ in profile["paths"])
        if outside <= FIT_INSIDE:
            expected = 1
        elif outside > FIT_OUTSIDE:
            expected = 0
        else:
            continue
        tally[expected] += 1
        if row[10] != expected:
            faults.append(f"profile {index}: guard fit {row[10]} with a path {outside:.1f} "
                          f"samples outside the guard span")
            break
    return faults


def against_channel(number, scenario, seen, shifts):
    nu = NU[scenario["mode"]]
    ng = nu // GUARD_DIV[scenario["guard"]]
    name = scenario["name"]
    phases = scenario["phases"]
    switch = phases[0][0]
    starts = [row[1] for row in seen]
    usable = [row[2] == 1 for row in seen]
    spans = [row[7] for row in seen]
    centres = [signed(row[6], 14) for row in seen]
    faults = []

    def spread(paths):
        delays = [d for d, _ in paths]
        return max(delays) - min(delays)

    if name.startswith("sfn_on") or name.startswith("echo_ng"):
        target = spread(phases[1][1])
        window = range(switch, switch + SWITCH_PROFILES)
        if not any(usable[i] and abs(spans[i] - target) <= SPAN_TOLERANCE for i in window):
            faults.append(f"no extent of {target:.1f} samples within {SWITCH_PROFILES} profiles "
                          "of the switch")
        for i in range(len(seen) - SETTLED, len(seen)):
            if not usable[i] or abs(spans[i] - target) > SPAN_TOLERANCE or \
                    abs(centres[i] - ng / 2) > CENTRE_TOLERANCE:
                faults.append(f"profile {i}: span {spans[i]} centre {centres[i]}, paths "
                              f"{target:.1f} apart around Ng/2 {ng // 2}")
                break
    elif name == "first_fade":
        before = physical(shifts[switch - 1], starts[switch - 1], nu)
        after = physical(shifts[-1], starts[-1], nu)
        if before != after:
            faults.append(f"anchor moved from {before} to {after} thirds through a fade")
        if abs(spans[-1] - spread(phases[0][1])) > SPAN_TOLERANCE:
            faults.append(f"final span {spans[-1]} after the first path returned")
    elif name == "first_long_fade":
        # The window must hold its place through the fade, so that the first
        # path returns inside the guard span
        fade_end = switch + phases[1][0]
        walk = max(abs(signed_window(shifts[i], nu) - signed_window(shifts[switch - 1], nu))
                   for i in range(switch, fade_end))
        if walk > FADE_WALK:
            faults.append(f"window moved {walk} samples while the first path faded")
        for i in range(fade_end, len(seen)):
            window = signed_window(shifts[i], nu)
            if any(not 0 <= delay + window <= ng for delay, _ in phases[2][1]):
                faults.append(f"profile {i}: a returned path outside the guard span, W {window}")
                break
    elif name == "first_late":
        target = spread(phases[1][1])
        for i in range(len(seen) - SETTLED, len(seen)):
            if not usable[i] or abs(spans[i] - target) > SPAN_TOLERANCE or \
                    abs(centres[i] - ng / 2) > CENTRE_TOLERANCE:
                faults.append(f"profile {i}: span {spans[i]} centre {centres[i]}, paths "
                              f"{target:.1f} apart around Ng/2 {ng // 2}")
                break
    elif name == "first_off":
        before = physical(shifts[switch - 1], starts[switch - 1], nu)
        after = physical(shifts[-1], starts[-1], nu)
        moved = (after - before) % nu
        wanted = 3 * spread(phases[0][1])
        if abs(moved - wanted) > ANCHOR_TOLERANCE:
            faults.append(f"anchor moved {moved} thirds after the first path went, not {wanted:.0f}")
    elif name == "pre_echo":
        before = physical(shifts[switch - 1], starts[switch - 1], nu)
        after = physical(shifts[-1], starts[-1], nu)
        moved = (before - after) % nu
        wanted = 3 * spread(phases[1][1])
        if abs(moved - wanted) > ANCHOR_TOLERANCE:
            faults.append(f"anchor moved {moved} thirds earlier for a pre-echo, not {wanted:.0f}")
    elif name == "drift":
        for index, phase in enumerate(phases):
            delay = phase[1][0][0]
            place = 3 * delay + 3 * shifts[index] - (3 * ng >> 1) + (nu >> 1)
            if starts[index] != 0 and not starts[index] <= place <= starts[index] + nu - 1:
                faults.append(f"profile {index}: path at {place:.0f} thirds outside the range "
                              f"from {starts[index]}")
                break
        if starts[-1] == starts[switch]:
            faults.append("anchor never moved with the drifting path")
    elif name == "wrap_start":
        if any(starts[:switch]):
            faults.append("anchor set on a path in the main lobe of the wrap point")
        if starts[-1] == 0:
            faults.append("no anchor once the path left the wrap point")
    elif name == "image_rise":
        target = spread(phases[0][1])
        for i in range(len(seen)):
            if usable[i] and abs(spans[i] - target) > SPAN_TOLERANCE:
                faults.append(f"profile {i}: span {spans[i]} with paths {target:.1f} apart, "
                              "an image at P/4 taken into the extent")
                break
        if sum(usable) < len(seen) // 2:
            faults.append(f"only {sum(usable)} of {len(seen)} profiles usable")
    elif name == "weak_rise":
        target = spread(phases[1][1])
        if not usable[switch] or abs(spans[switch] - target) > SPAN_TOLERANCE:
            faults.append(f"profile {switch}: span {spans[switch]} on the rise that brings a "
                          f"path 10.5 dB below the new peak, paths {target:.1f} apart")
        for i in range(len(seen) - SETTLED, len(seen)):
            if not usable[i] or abs(spans[i] - target) > SPAN_TOLERANCE:
                faults.append(f"profile {i}: span {spans[i]}, paths {target:.1f} apart")
                break
    elif name == "restart":
        cleared = sum(phase[0] for phase in phases[:3])
        if starts[cleared] != 0:
            faults.append(f"range start {starts[cleared]} on the first profile after a restart")
    return faults


def main():
    outdir = sys.argv[1]
    model = [[int(v) for v in line.split()] for line in open(os.path.join(outdir, "model.txt"))]
    shifts = [[int(v) for v in line.split()] for line in open(os.path.join(outdir, "shifts.txt"))]
    result = [[int(v) for v in line.split()] for line in open(os.path.join(outdir, "result.txt"))]
    failed = False
    offset = 0
    tally = [0, 0]
    for number, scenario in enumerate(gen.SCENARIOS):
        expected = [row[1:] for row in model if row[0] == number]
        scenario_shifts = [row[1] for row in shifts if row[0] == number]
        seen = result[offset:offset + len(expected)]
        offset += len(expected)
        faults = compare(number, expected, seen)
        if not faults:
            faults = against_channel(number, scenario, seen, scenario_shifts)
        if not faults:
            faults = guard_fit_against_channel(scenario, seen, scenario_shifts, tally)
        for fault in faults:
            print(f"FAIL scenario {number} {scenario['name']}: {fault}")
            failed = True
        if not faults:
            print(f"scenario {number} {scenario['name']}: {len(seen)} profiles match")
    if offset != len(result):
        print(f"FAIL {len(result)} results for {offset} profiles")
        failed = True
    print(f"guard fit against the channel: {tally[1]} profiles inside, {tally[0]} outside")
    if tally[0] < 6 or tally[1] < 100:
        print("FAIL too few profiles with the paths clearly inside or outside the guard span")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
