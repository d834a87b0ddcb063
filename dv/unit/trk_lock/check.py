#!/usr/bin/env python3
# =============================================================================
# check.py : lock bit, integrator and output against the detector model
# =============================================================================
import os
import sys

import numpy as np


def main():
    outdir = sys.argv[1]
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen
    threshold = gen.THRESHOLD
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=2)
    failed = False
    if result.shape[0] != model.shape[0]:
        print(f"FAIL {result.shape[0]} updates recorded for {model.shape[0]}")
        sys.exit(1)

    for column, name in ((0, "lock"), (2, "integrator"), (3, "output")):
        seen = result[:, column if column == 0 else column - 1]
        mismatch = np.nonzero(seen != model[:, column])[0]
        if len(mismatch):
            update = int(mismatch[0])
            print(f"FAIL {name} {seen[update]} against model {model[update, column]} "
                  f"at update {update}")
            failed = True

    # Lock must fall exactly at the first update whose filtered error is
    # above the threshold or at a hold, and only there
    lock = result[:, 0]
    filtered = np.abs(model[:, 1])
    holds = np.loadtxt(os.path.join(outdir, "errors.txt"), dtype=np.int64, skiprows=1,
                       ndmin=2)[:, 1]
    falls = 0
    for update in range(1, len(lock)):
        above = filtered[update] > threshold or holds[update] != 0
        if lock[update - 1] and above and lock[update]:
            print(f"FAIL lock held at update {update} with filtered error {model[update, 1]}")
            failed = True
        if lock[update - 1] and not lock[update]:
            falls += 1
            if not above:
                print(f"FAIL lock fell at update {update} with filtered error {model[update, 1]}")
                failed = True
    if falls < 5:
        print(f"FAIL only {falls} lock falls seen")
        failed = True
    print(f"METRIC lock_falls {falls}")

    # Updates from each step to the fall of lock
    with open(os.path.join(outdir, "marks.txt")) as handle:
        for line in handle:
            name, start = line.split()
            start = int(start)
            if not lock[start - 1]:
                print(f"FAIL not locked before {name}")
                failed = True
                continue
            after = np.nonzero(lock[start:] == 0)[0]
            updates = int(after[0]) + 1 if len(after) else -1
            print(f"METRIC {name}_fall_update {updates}")
            if updates < 0:
                print(f"FAIL lock held after {name}")
                failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
