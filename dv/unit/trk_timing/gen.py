#!/usr/bin/env python3
# =============================================================================
# gen.py : timing loop scenarios, synthetic profiles and the loop model
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "trk_profile"))
from profile_model import ProfileModel  # noqa: E402

NU = {0: 2048, 1: 8192}
K = {0: 1705, 1: 6817}
POINTS = {0: 1024, 1: 4096}
GUARD_DIV = {0: 32, 1: 16, 2: 8, 3: 4}
PEAK = 6000.0
NOISE_DB = -30.0
INT_WINDOW = 2
FIRST_PROFILE = 4
# Timing loop settings: acq kp, acq ki, trk kp, trk ki, threshold, count
TIM_CFG = (1, 15, 2, 15, 16, 8)
DEADBAND = 16
LEVEL = 16
MAX_STEP = 4
HOLD = 8
FORGET = 64

# Paths as (delay in samples in the W = 0 window frame, complex gain). Each
# scenario may switch to a second channel at a given window.
SCENARIOS = [
    # one path, 30 samples late in the guard
    dict(mode=0, guard=3, windows=180, paths=[(30.0, 1.0)]),
    # two paths at 40 and 501 with the window 50 samples early, then the
    # second path moves to 400, which the window extent follows after forget
    # profiles
    dict(mode=0, guard=3, windows=480, paths=[(90.0, 1.0), (551.0, 0.7j)],
         change=200, paths2=[(90.0, 1.0), (450.0, 0.7j)]),
    # 0 dB echo at 0.9 Ng, first path 80 samples early
    dict(mode=0, guard=3, windows=120, paths=[(-80.0, 1.0), (-80.0 + 460.8, -1.0)]),
    # 0 dB echo at 0.9 Ng, first path 80 samples late
    dict(mode=0, guard=3, windows=120, paths=[(80.0, 1.0), (80.0 + 460.8, 1.0j)]),
    # 0 dB echo at exactly Ng
    dict(mode=0, guard=3, windows=120, paths=[(40.0, 1.0), (40.0 + 512.0, 1.0)]),
    # 8K guard 1/4, 0 dB echo at 0.9 Ng, first path 200 samples late
    dict(mode=1, guard=3, windows=120, paths=[(200.0, 1.0), (200.0 + 1843.2, 1.0)]),
    # two paths 250 apart, the later one gone for the profiles of windows 100
    # to 112 and the earlier one for those of windows 140 to 142
    dict(mode=0, guard=3, windows=200, paths=[(90.0, 1.0), (340.0, 0.8j)],
         fades=[(100, 114, [(90.0, 1.0)]), (140, 144, [(340.0, 0.8j)])]),
    # the same paths with the later one absent from the first five profiles,
    # which the first move must still see
    dict(mode=0, guard=3, windows=120, paths=[(90.0, 1.0), (340.0, 0.8j)],
         fades=[(0, 14, [(90.0, 1.0)])], settled=23),
    # one path, then a 0 dB path switched on 0.6 Ng later, which leaves the
    # guard of the centred window and must be taken in by a jump
    dict(mode=0, guard=3, windows=180, paths=[(30.0, 1.0)],
         change=100, paths2=[(30.0, 1.0), (30.0 + 307.2, 1.0)], jump=True),
    # the same in guard 1/8 with the new path 0.9 Ng later
    dict(mode=0, guard=2, windows=180, paths=[(30.0, 1.0)],
         change=100, paths2=[(30.0, 1.0), (30.0 + 230.4, -1.0j)], jump=True),
    # a 0 dB path 0.9 Ng later switched on in guard 1/4, which only the
    # anchored read range shows as a post-echo
    dict(mode=0, guard=3, windows=180, paths=[(30.0, 1.0)],
         change=100, paths2=[(30.0, 1.0), (30.0 + 460.8, 1.0)], jump=True),
    # a 0 dB echo at 0.9 Ng switched off, after which the window comes back
    # to the one path at the step limit, forget profiles later, with the lock
    # held
    dict(mode=0, guard=3, windows=480, paths=[(30.0, 1.0), (30.0 + 460.8, 1.0)],
         change=100, paths2=[(30.0, 1.0)], jump=True),
]


def profile(mode, paths, rng):
    nu = NU[mode]
    points = POINTS[mode]
    centre = (K[mode] - 1) // 2
    k = np.arange(0, K[mode], 3)
    grid = np.zeros(points, dtype=complex)
    for delay, gain in paths:
        grid[:len(k)] += gain * np.exp(-2j * np.pi * (k - centre) * delay / nu)
    taps = np.fft.ifft(grid)
    taps *= PEAK / np.max(np.abs(taps))
    sigma = PEAK * 10 ** (NOISE_DB / 20) / np.sqrt(2)
    taps += sigma * (rng.standard_normal(points) + 1j * rng.standard_normal(points))
    return np.round(taps.real).astype(int), np.round(taps.imag).astype(int)


def run_model(scenario, taps_by_window):
    """Windows s carry W_s. The profile of every second symbol from
    FIRST_PROFILE arrives in window s + 2 and its move acts from s + 3."""
    mode = scenario["mode"]
    nu = NU[mode]
    ng = nu // GUARD_DIV[scenario["guard"]]
    acq_kp, acq_ki, trk_kp, trk_ki, thr, count_max = TIM_CFG
    shift = 0
    shifts = []
    integ = filt = count = residue = 0
    lock = False
    extent = (0, 0, 0)
    profiles = ProfileModel(mode, scenario["guard"], LEVEL, HOLD, MAX_STEP, FORGET)
    moves = {}
    rows = []
    first_move = True
    jump = None
    for s in range(scenario["windows"]):
        if s in moves:
            shift = (shift - moves[s]) % nu
        shifts.append(shift)
        rows.append([s, shift, int(lock), *extent])
        source = s - 2
        if source < FIRST_PROFILE or source % 2:
            continue
        # Profiles of windows before the first move took effect are dropped
        stale = jump is not None and source < jump
        re, im = taps_by_window(source)
        # Scan, extent hold and anchor. After a restart the first HOLD - 1
        # extents only gather edges.
        result = profiles.profile(re, im, shifts[source])
        if not result["usable"] or stale:
            continue
        jump = None
        error = result["error"]
        extent = (1, result["centre"], result["span"])
        misfit = not result["fits"]
        if first_move or result["jump"]:
            # The first move and a jump take the whole error, up to half the
            # guard, bypass the filter and clear the residue
            moves[s + 1] = max(-(ng // 2), min(ng // 2, (error + 8) >> 4))
            first_move = False
            residue = 0
            jump = s + 1
            continue
        kp, ki = (trk_kp, trk_ki) if lock else (acq_kp, acq_ki)
        scaled = (lambda e, n: 0 if n == 15 else (e << 8) >> n)
        drive = 0 if abs(error) < DEADBAND else error
        integ += scaled(drive, ki)
        out = (integ + scaled(drive, kp)) >> 8
        # The detector sees no error while the extent fits the guard
        filt += ((error if misfit else 0) - filt) >> 2
        # Lock is gained after count_max updates in a row under the
        # threshold and lost at the first update above it
        under = abs(filt) <= thr
        if lock or not under:
            count = 0
            lock = lock and under
        elif count + 1 >= count_max:
            count = 0
            lock = True
        else:
            count += 1
        total = residue + out
        step = max(-MAX_STEP, min(MAX_STEP, (total + 8) >> 4))
        residue = max(-8, min(7, total - 16 * step))
        moves[s + 1] = step
    return rows


def channel_plan(scenario):
    """Channels of a scenario and the channel of the profile of each window"""
    windows = scenario["windows"]
    channels = [scenario["paths"]]
    channel_of = [0] * windows
    if "change" in scenario:
        channels.append(scenario["paths2"])
        for s in range(scenario["change"], windows):
            channel_of[s] = len(channels) - 1
    for start, end, paths in scenario.get("fades", []):
        channels.append(paths)
        for s in range(start, end):
            channel_of[s] = len(channels) - 1
    return channels, channel_of


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(5)
    with open(os.path.join(outdir, "scenarios.txt"), "w") as spec, \
            open(os.path.join(outdir, "taps.txt"), "w") as taps_file, \
            open(os.path.join(outdir, "model.txt"), "w") as model_file:
        spec.write(f"{len(SCENARIOS)} {INT_WINDOW} {FIRST_PROFILE} {LEVEL} {MAX_STEP} " +
                   " ".join(str(v) for v in TIM_CFG) + f" {HOLD}\n")
        for number, scenario in enumerate(SCENARIOS):
            channels, channel_of = channel_plan(scenario)
            sets = [profile(scenario["mode"], paths, rng) for paths in channels]

            def taps_by_window(source, sets=sets, channel_of=channel_of):
                return sets[channel_of[source]]

            rows = run_model(scenario, taps_by_window)
            spec.write(f"{scenario['mode']} {scenario['guard']} {scenario['windows']} "
                       f"{len(sets)}\n" + " ".join(str(c) for c in channel_of) + "\n")
            for re, im in sets:
                for a, b in zip(re, im):
                    taps_file.write(f"{a} {b}\n")
            for row in rows:
                model_file.write(f"{number} " + " ".join(str(v) for v in row) + "\n")
            nu = NU[scenario["mode"]]
            ng = nu // GUARD_DIV[scenario["guard"]]
            final = rows[-1]
            delays = [d for d, _ in scenario.get("paths2", scenario["paths"])]
            print(f"scenario {number}: final W {final[1]} ({(final[1] + nu // 2) % nu - nu // 2}), "
                  f"lock {final[2]}, extent centre {final[4]} span {final[5]}, "
                  f"paths {delays}, Ng/2 {ng // 2}")


if __name__ == "__main__":
    main()
