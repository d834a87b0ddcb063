#!/usr/bin/env python3
# =============================================================================
# gen.py : profile scenarios for the scan and the read-range anchor
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from profile_model import GUARD_DIV, NU, ProfileModel  # noqa: E402

K = {0: 1705, 1: 6817}
POINTS = {0: 1024, 1: 4096}
PEAK = 6000.0
NOISE_DB = -30.0
LEVEL = 16
HOLD = 8
MAX_STEP = 4
TWO_PATHS = [(0.0, 1.0), (250.0, 0.8j)]

# Each phase is (profiles, paths as (delay at W = 0, gain)). follow moves W
# as a timing loop without a filter would, from the model's error. A phase may
# also carry hold (the fade hold input), reject (i_accept low) or clear (a
# restart before its first profile), then the peak amplitude of its profiles
# against PEAK, and then images, taps that the response carries but the
# channel does not. A scenario may set its own noise level.
SCENARIOS = [
    # 0 dB echo at 0.9 Ng switched on while locked, 2K and 8K guard 1/4
    dict(name="sfn_on_2k", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(30.0, 1.0)]), (20, [(30.0, 1.0), (30.0 + 460.8, 1.0)])]),
    dict(name="sfn_on_8k", mode=1, guard=3, forget=64, follow=True,
         phases=[(30, [(120.0, 1.0)]), (20, [(120.0, 1.0), (120.0 + 1843.2, -1.0)])]),
    # 0 dB echo at exactly Ng switched on, 2K and 8K guard 1/4
    dict(name="echo_ng_2k", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(30.0, 1.0)]), (20, [(30.0, 1.0), (30.0 + 512.0, 1.0j)])]),
    dict(name="echo_ng_8k", mode=1, guard=3, forget=64, follow=True,
         phases=[(30, [(200.0, 1.0)]), (20, [(200.0, 1.0), (200.0 + 2048.0, 1.0)])]),
    # first of two paths 0.8 Ng apart absent for 25 profiles, then back
    dict(name="first_fade", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(100.0, 1.0), (509.6, 0.8j)]), (25, [(509.6, 0.8j)]),
                 (25, [(100.0, 1.0), (509.6, 0.8j)])]),
    # first of two paths 0.8 Ng apart absent for 40 profiles, longer than the
    # hold and its decay, then back
    dict(name="first_long_fade", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(100.0, 1.0), (509.6, 0.8j)]), (40, [(509.6, 0.8j)]),
                 (20, [(100.0, 1.0), (509.6, 0.8j)])]),
    # first path switched off for good, with a forget time of 16 profiles
    dict(name="first_off", mode=0, guard=3, forget=16, follow=True,
         phases=[(30, [(100.0, 1.0), (509.6, 0.8j)]), (50, [(509.6, 0.8j)])]),
    # path 6 dB down switched on 0.4 (P - Ng)/2 before the main path
    dict(name="pre_echo", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(100.0, 1.0)]), (20, [(100.0, 1.0), (100.0 - 0.4 * 256.0 / 3.0, 0.5)])]),
    # one path drifting later by 1.5 samples a profile with the window held,
    # which the anchor must follow to the end of the range
    dict(name="drift", mode=0, guard=0, forget=255, follow=False,
         phases=[(1, [(10.0 + 1.5 * n, 1.0)]) for n in range(260)]),
    # a first path just inside the start of the centred range sets no anchor
    dict(name="wrap_start", mode=0, guard=3, forget=64, follow=False,
         phases=[(20, [(-85.0, 1.0)]), (12, [(-40.0, 1.0)])]),
    # restart in mid-run, and profiles not accepted or held
    dict(name="restart", mode=0, guard=3, forget=64, follow=True,
         phases=[(24, [(60.0, 1.0)]), (6, [(60.0, 1.0)], "reject"), (6, [(60.0, 1.0)], "hold"),
                 (24, [(-30.0, 1.0), (300.0, 0.7)], "clear")]),
    # 0.9 Ng in guard 1/8 and in 8K guard 1/32
    dict(name="sfn_on_2k_8", mode=0, guard=2, forget=64, follow=True,
         phases=[(30, [(10.0, 1.0)]), (20, [(10.0, 1.0), (10.0 + 230.4, -1.0j)])]),
    dict(name="sfn_on_8k_32", mode=1, guard=0, forget=64, follow=True,
         phases=[(30, [(50.0, 1.0)]), (20, [(50.0, 1.0), (50.0 + 230.4, 1.0)])]),
    # first of two paths 250 samples apart in a fade for the first profiles
    # after a restart, so that only the held edges show it
    dict(name="first_late", mode=0, guard=3, forget=64, follow=True,
         phases=[(4, [(250.0, 0.8j)]), (30, [(0.0, 1.0), (250.0, 0.8j)])]),
    # 0 dB echo switched on 0.4 Ng after a path, inside the remaining span
    dict(name="inside_on_2k", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(30.0, 1.0)]), (20, [(30.0, 1.0), (30.0 + 204.8, -1.0)])]),
    # the later of two paths 0.9 Ng apart switched off
    dict(name="sfn_off_2k", mode=0, guard=3, forget=64, follow=True,
         phases=[(30, [(30.0, 1.0), (30.0 + 460.8, 1.0j)]), (20, [(30.0, 1.0)])]),
    # two paths 250 samples apart whose peak rises by 9.6, 7.1 and 4.0 dB in
    # one profile, which then also shows an image 15 to 19.5 dB below its own
    # peak at +P/4 of the later path or -P/4 of the earlier one, as a fast
    # fade leaves in the estimator's request
    dict(name="image_rise", mode=0, guard=3, forget=64, follow=True, noise=-40.0,
         phases=[(24, TWO_PATHS, "", 0.33),
                 (1, TWO_PATHS, "", 1.0, [(250.0 + 2048 / 12, 0.106)]),
                 (1, TWO_PATHS, "", 1.0),
                 (10, TWO_PATHS, "", 0.33),
                 (1, TWO_PATHS, "", 0.75, [(-2048 / 12, 0.125)]),
                 (1, TWO_PATHS, "", 0.75),
                 (10, TWO_PATHS, "", 0.33),
                 (1, TWO_PATHS, "", 0.52, [(250.0 + 2048 / 12, 0.17)]),
                 (8, TWO_PATHS, "", 0.33)]),
    # a real path 10.5 dB below the new peak that comes with a rise of 9.6 dB
    dict(name="weak_rise", mode=0, guard=3, forget=64, follow=True, noise=-40.0,
         phases=[(24, TWO_PATHS, "", 0.33), (12, TWO_PATHS + [(400.0, 0.3)], "", 1.0)]),
]


def taps(mode, paths, rng, scale=1.0, noise_db=NOISE_DB):
    nu = NU[mode]
    centre = (K[mode] - 1) // 2
    k = np.arange(0, K[mode], 3)
    grid = np.zeros(POINTS[mode], dtype=complex)
    for delay, gain in paths:
        grid[:len(k)] += gain * np.exp(-2j * np.pi * (k - centre) * delay / nu)
    values = np.fft.ifft(grid)
    values *= PEAK * scale / np.max(np.abs(values))
    sigma = PEAK * 10 ** (noise_db / 20) / np.sqrt(2)
    values += sigma * (rng.standard_normal(POINTS[mode]) + 1j * rng.standard_normal(POINTS[mode]))
    return np.round(values.real).astype(int), np.round(values.imag).astype(int)


def profiles_of(scenario):
    rows = []
    for phase in scenario["phases"]:
        count, paths = phase[0], phase[1]
        flag = phase[2] if len(phase) > 2 else ""
        scale = phase[3] if len(phase) > 3 else 1.0
        images = phase[4] if len(phase) > 4 else []
        for index in range(count):
            rows.append(dict(paths=paths, clear=int(flag == "clear" and index == 0),
                             hold=int(flag == "hold"), accept=int(flag != "reject"),
                             scale=scale, images=images))
    return rows


def run(scenario, rng):
    """Profiles with their W and the model's outputs"""
    mode, guard = scenario["mode"], scenario["guard"]
    nu = NU[mode]
    ng = nu // GUARD_DIV[guard]
    model = ProfileModel(mode, guard, LEVEL, HOLD, MAX_STEP, scenario["forget"])
    shift = 0
    moved_once = False
    out = []
    for row in profiles_of(scenario):
        if row["clear"]:
            model.clear()
            moved_once = False
        re, im = taps(mode, row["paths"] + row["images"], rng, row["scale"],
                      scenario.get("noise", NOISE_DB))
        result = model.profile(re, im, shift, bool(row["hold"]), bool(row["accept"]))
        out.append((row, shift, re, im, result))
        if scenario["follow"] and result["usable"]:
            error = result["error"]
            if result["jump"] or not moved_once:
                move = max(-(ng // 2), min(ng // 2, (error + 8) >> 4))
                moved_once = True
            elif abs(error) < 16:
                move = 0
            else:
                move = max(-MAX_STEP, min(MAX_STEP, (error + 8) >> 4))
            shift = (shift - move) % nu
    return out


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(23)
    with open(os.path.join(outdir, "profiles.txt"), "w") as spec, \
            open(os.path.join(outdir, "model.txt"), "w") as model_file, \
            open(os.path.join(outdir, "shifts.txt"), "w") as shift_file:
        spec.write(f"{len(SCENARIOS)} {LEVEL} {HOLD} {MAX_STEP}\n")
        for number, scenario in enumerate(SCENARIOS):
            rows = run(scenario, rng)
            spec.write(f"{scenario['mode']} {scenario['guard']} {scenario['forget']} {len(rows)}\n")
            for row, shift, re, im, result in rows:
                spec.write(f"{shift} {row['clear']} {row['hold']} {row['accept']}\n")
                spec.write(" ".join(f"{a} {b}" for a, b in zip(re, im)) + "\n")
                values = [result["start"], result["usable"], result["guard_fit"]]
                if result["usable"]:
                    values += [result["jump"], result["fits"], result["error"], result["centre"],
                               result["span"], result["first"], result["last"]]
                model_file.write(f"{number} " + " ".join(str(v) for v in values) + "\n")
                shift_file.write(f"{number} {shift}\n")
            print(f"scenario {number} {scenario['name']}: {len(rows)} profiles")


if __name__ == "__main__":
    main()
