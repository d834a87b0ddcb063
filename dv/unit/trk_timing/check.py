#!/usr/bin/env python3
# =============================================================================
# check.py : window shift, lock and extent against the timing loop model
# =============================================================================
import os
import sys

import numpy as np

NU = {0: 2048, 1: 8192}
GUARD_DIV = {0: 32, 1: 16, 2: 8, 3: 4}
HOLD_WINDOWS = 40           # W must stay put this long before the end
SPAN_TOLERANCE = 2          # samples, extent against the path spread
CENTRE_TOLERANCE = 1        # samples, extent middle against Ng/2
JUMP_WINDOWS = 16           # windows from a switched-on path to a window that holds it


def main():
    outdir = sys.argv[1]
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=2)
    failed = False
    for number, scenario in enumerate(gen.SCENARIOS):
        expected = model[model[:, 0] == number][:, 1:]
        seen = result[result[:, 0] == number][:, 1:]
        windows = scenario["windows"]
        if seen.shape[0] < windows:
            print(f"FAIL scenario {number}: {seen.shape[0]} windows recorded for {windows}")
            failed = True
            continue
        seen = seen[:windows]
        mismatch = np.nonzero(np.any(seen != expected, axis=1))[0]
        if len(mismatch):
            window = int(mismatch[0])
            print(f"FAIL scenario {number}: window {window} shift, lock, extent "
                  f"{seen[window, 1:].tolist()} against model {expected[window, 1:].tolist()}")
            failed = True

        # Against the channel itself, independent of the model
        nu = NU[scenario["mode"]]
        ng = nu // GUARD_DIV[scenario["guard"]]
        delays = [d for d, _ in scenario.get("paths2", scenario["paths"])]
        shift = seen[-1, 1]
        signed_shift = (shift + nu // 2) % nu - nu // 2
        middle = (min(delays) + max(delays)) / 2 + signed_shift
        spread = max(delays) - min(delays)
        held = np.all(seen[-HOLD_WINDOWS:, 1] == shift)
        locked = seen[-1, 2] == 1
        print(f"METRIC scenario{number}_final_shift {signed_shift} middle {middle:.2f} "
              f"span {seen[-1, 5]} spread {spread:.1f} held {int(held)} lock {int(locked)}")
        if not held or not locked:
            print(f"FAIL scenario {number}: W not held for {HOLD_WINDOWS} windows or not locked")
            failed = True
        if abs(middle - ng / 2) > CENTRE_TOLERANCE + 0.5:
            print(f"FAIL scenario {number}: paths centred at {middle:.2f}, Ng/2 is {ng // 2}")
            failed = True
        if abs(seen[-1, 5] - spread) > SPAN_TOLERANCE:
            print(f"FAIL scenario {number}: span {seen[-1, 5]} for a spread of {spread:.1f}")
            failed = True
        if abs(seen[-1, 4] - ng // 2) > CENTRE_TOLERANCE:
            print(f"FAIL scenario {number}: extent centre {seen[-1, 4]}")
            failed = True
        if min(delays) + signed_shift < 0 or max(delays) + signed_shift > ng:
            print(f"FAIL scenario {number}: a path lies outside the guard after convergence")
            failed = True
        if "change" in scenario:
            before = seen[scenario["change"] - 1, 1]
            print(f"METRIC scenario{number}_shift_before_change {(before + nu // 2) % nu - nu // 2}")
            if not np.all(seen[scenario["change"] - 60:scenario["change"] + 1, 1] == before):
                print(f"FAIL scenario {number}: W moved in the 60 windows before the change")
                failed = True
        if scenario.get("jump"):
            # The jump takes the new path in within 16 windows, lock held
            change = scenario["change"]
            inside = [w for w in range(change, windows)
                      if all(0 <= d + (seen[w, 1] + nu // 2) % nu - nu // 2 <= ng
                             for d in delays)]
            taken = inside[0] - change if inside else -1
            kept = np.all(seen[change - 1:, 2] == 1)
            print(f"METRIC scenario{number}_jump inside the guard {taken} windows after the "
                  f"switch, lock held {int(kept)}")
            if taken < 0 or taken > JUMP_WINDOWS or not kept:
                print(f"FAIL scenario {number}: switched-on path not taken in within "
                      f"{JUMP_WINDOWS} windows with lock held")
                failed = True
        if "settled" in scenario:
            # The first move already places the window for good
            still = np.all(seen[scenario["settled"]:, 1] == shift)
            print(f"METRIC scenario{number}_settled_from_first_move {int(still)}")
            if not still:
                print(f"FAIL scenario {number}: W moved after the first move")
                failed = True
        elif "fades" in scenario:
            # Fades shorter than the hold leave the window and the lock alone
            start = scenario["fades"][0][0]
            end = scenario["fades"][-1][1] + 2 + 2 * gen.HOLD
            before = seen[start, 1]
            still = np.all(seen[start:end, 1] == before)
            kept = np.all(seen[start:end, 2] == 1)
            print(f"METRIC scenario{number}_fades W held {int(still)} lock held {int(kept)} "
                  f"windows {start} to {end - 1}")
            if not still or not kept:
                print(f"FAIL scenario {number}: W or lock changed through the fades")
                failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
