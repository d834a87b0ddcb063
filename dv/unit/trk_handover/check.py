#!/usr/bin/env python3
# =============================================================================
# check.py : hand-over and settling against the loop model
# =============================================================================
import math
import os
import sys

import numpy as np


def main():
    outdir = sys.argv[1]
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen
    acc_log2, window = gen.CFG[8], gen.CFG[9]
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=2)
    failed = False
    if result.shape != model.shape:
        print(f"FAIL {result.shape[0]} updates recorded for {model.shape[0]}")
        sys.exit(1)

    for column, name in ((0, "lock"), (1, "integrator"), (2, "output"), (3, "error taken")):
        mismatch = np.nonzero(result[:, column] != model[:, column])[0]
        if len(mismatch):
            update = int(mismatch[0])
            print(f"FAIL {name} {result[update, column]} against model {model[update, column]} "
                  f"at update {update}")
            failed = True

    # Rules checked on the device alone: lock comes no sooner than the
    # settling updates after a hand-over, and a locked step of twice the
    # threshold on the accumulated error clears it within n(m) updates.
    lock = result[:, 0]
    marks = {}
    with open(os.path.join(outdir, "marks.txt")) as handle:
        for line in handle:
            name, index = line.split()
            marks[name] = int(index)
    rises = [u for u in range(1, len(lock)) if lock[u] and not lock[u - 1]]
    first = rises[0] if rises else -1
    settle = 2 << acc_log2
    print(f"METRIC first_lock_update {first}")
    # The hand-over comes at the lock_count-th update at the earliest
    if first < gen.CFG[7] - 1 + settle:
        print(f"FAIL lock at update {first}, before the {settle} settling updates")
        failed = True
    if not lock[marks["locked_step"] - 1]:
        print("FAIL not locked before the step")
        failed = True
    after = np.nonzero(lock[marks["locked_step"]:] == 0)[0]
    fall = int(after[0]) + 1 if len(after) else -1
    limit = math.ceil(math.log(3) / -math.log(1 - 2.0 ** -window))
    print(f"METRIC step_fall_update {fall} limit {limit}")
    if fall < 0 or fall > limit:
        print(f"FAIL step cleared lock at update {fall}, limit {limit}")
        failed = True
    start = marks["settle_abort"]
    if lock[start:start + 18].any():
        print("FAIL lock set during the aborted settling")
        failed = True
    if not lock[-1]:
        print("FAIL not locked at the end")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
