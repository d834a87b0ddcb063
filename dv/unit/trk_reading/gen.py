#!/usr/bin/env python3
# =============================================================================
# gen.py : profiles and centroids for the reading check
# =============================================================================
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "trk_profile"))
from gen import taps  # noqa: E402
from profile_model import GUARD_DIV, NU  # noqa: E402

LEVEL = 16
HOLD = 4
MAX_STEP = 4
READ_LOG2 = 3
MARGIN = 16
BEFORE = 16     # profiles before the first path is switched on
AFTER = 48      # profiles after it


def two_paths(name, mode, first, spread, first_db):
    gain = 10 ** (first_db / 20)
    return dict(name=name, mode=mode, guard=3,
                before=[(first + spread, 1.0)],
                after=[(first, gain), (first + spread, 1.0j)])


# Each case holds the paths before and after the switch-on, as (delay in the
# window frame in samples, gain). The window is held still (W = 0).
CASES = []
for spread, label in ((250.0, "250"), (460.8, "0.9ng"), (512.0, "ng")):
    for first_db in (-6, -3, 0, 3, 6):
        CASES.append(two_paths(f"spread_{label}_{first_db:+d}dB", 0, 40.0, spread, first_db))
CASES.append(dict(name="three_equal", mode=0, guard=3,
                  before=[(290.0, 1.0), (540.0, 1.0j)],
                  after=[(40.0, 1.0), (290.0, 1.0j), (540.0, -1.0)]))
CASES.append(two_paths("spread_0.9ng_8k", 1, 160.0, 1843.2, 0))
# Acquisition left the first path 315 samples ahead of the window and the
# echo at 0.9 Ng, so the anchor first takes the echo and the reading check must
# move the range to the period that holds the first path
CASES.append(dict(name="ahead_0.9ng", mode=0, guard=3,
                  before=[(-315.0, 1.0), (145.8, np.exp(0.67j))],
                  after=[(-315.0, 1.0), (145.8, np.exp(0.67j))], moves=1))
# As ahead_0.9ng with the first path at +6 dB and its peak just inside a bin.
# A weak path 4 thirds ahead of it, present on every fourth profile, leaves
# power below the candidate share in the bin before the peak bin
CASES.append(dict(name="ahead_lobe_6dB", mode=0, guard=3,
                  before=[(-944 / 3, 2.0), (-208 / 3, 1.0j)],
                  after=[(-944 / 3, 2.0), (-208 / 3, 1.0j)], moves=1,
                  flicker=(-948 / 3, 0.8, 4)))
# As spread_250_+0dB with the first path on from profile 6, after the anchor
# is set, and the window jumping by 30 samples and back on the profile after
# every centroid. The centroid already lies in the frame of the jumped window.
CASES.append(dict(two_paths("jump_250", 0, 40.0, 250.0, 0), before_count=6, jump=30))
# As spread_250_+0dB with the first path on from profile 6 and every path
# stepping 4 thirds earlier on every second profile up to profile 56, so the
# Earlier rule moves the anchor as often
CASES.append(dict(two_paths("creep_250", 0, 60.0, 250.0, 0), before_count=6,
                  creep=(-4 / 3, 2, 28)))
# Control: both paths present from the start, so the anchor is right at once
CASES.append(dict(name="kept_250", mode=0, guard=3,
                  before=[(40.0, 0.5), (290.0, 1.0j)],
                  after=[(40.0, 0.5), (290.0, 1.0j)]))


def centroid(paths):
    """Power-weighted mean delay in the window frame, in samples"""
    power = np.array([abs(gain) ** 2 for _, gain in paths])
    delay = np.array([d for d, _ in paths])
    return int(np.rint(np.sum(power * delay) / np.sum(power)))


def paths_of(case, profile):
    """Paths of a profile, moved by their creep"""
    paths = case["before"] if profile < case.get("before_count", BEFORE) else case["after"]
    if "creep" in case:
        step, every, steps = case["creep"]
        moved = step * min(profile // every, steps)
        paths = [(delay + moved, gain) for delay, gain in paths]
    return paths


def window_shift(case, profile, period):
    """W of a profile, in samples"""
    if "jump" not in case:
        return 0
    return case["jump"] if (profile // period) % 2 == 0 else 0


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(41)
    period = 1 << READ_LOG2
    with open(os.path.join(outdir, "profiles.txt"), "w") as spec, \
            open(os.path.join(outdir, "expect.txt"), "w") as expect:
        spec.write(f"{len(CASES)} {LEVEL} {HOLD} {MAX_STEP} {READ_LOG2} {MARGIN}\n")
        for case in CASES:
            mode, guard = case["mode"], case["guard"]
            nu = NU[mode]
            ng = nu // GUARD_DIV[guard]
            pre = nu // 2 - 3 * ng // 2
            count = BEFORE + AFTER
            spec.write(f"{mode} {guard} 64 {count}\n")
            for profile in range(count):
                paths = paths_of(case, profile)
                # A centroid closes every period profiles, over the paths then on
                flag = int(profile % period == 0 and profile >= period)
                shift = window_shift(case, profile, period)
                value = centroid(paths) + shift if flag else 0
                spec.write(f"{shift % nu} 0 0 1 {flag} {value} {shift if flag else 0}\n")
                if "flicker" in case:
                    delay, gain, every = case["flicker"]
                    if profile % every == 0:
                        paths = paths + [(delay, gain)]
                re, im = taps(mode, paths, rng)
                spec.write(" ".join(f"{a} {b}" for a, b in zip(re, im)) + "\n")
            delays = sorted(d for d, _ in paths_of(case, count - 1))
            first = 3 * delays[0] + pre
            span = 3 * (delays[-1] - delays[0])
            moves = case.get("moves", int(sorted(d for d, _ in case["before"])[0] != delays[0]))
            expect.write(f"{case['name']} {mode} {count} {first:.1f} {span:.1f} {moves}\n")
            print(f"{case['name']}: {count} profiles")


if __name__ == "__main__":
    main()
