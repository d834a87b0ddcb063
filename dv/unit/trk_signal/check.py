#!/usr/bin/env python3
# =============================================================================
# check.py : coherence decisions against the model and the scenario
# =============================================================================
import os
import sys

import numpy as np

# Share of passes judged wrongly that each case may show
NOISE_LIMIT = 0.002
SIGNAL_LIMIT = 0.05


def main():
    outdir = sys.argv[1]
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=1)
    failed = False
    if result.shape[0] != model.shape[0]:
        print(f"FAIL {result.shape[0]} decisions for {model.shape[0]} passes")
        sys.exit(1)
    mismatch = np.nonzero(result != model[:, 2])[0]
    if len(mismatch):
        print(f"FAIL {len(mismatch)} decisions differ from the model, first at pass "
              f"{int(mismatch[0])}")
        failed = True

    # Against the truth of the scenario
    for number, case in enumerate(gen.CASES):
        rows = model[:, 0] == number
        truth = model[rows, 1]
        seen = result[rows]
        wrong = np.mean(seen != truth)
        ratio = model[rows, 3] / (2.0 * model[rows, 4] + 1.0)
        limit = SIGNAL_LIMIT if truth[0] else NOISE_LIMIT
        print(f"METRIC {case[0]} wrong {wrong:.4f} of {len(seen)} ratio min {ratio.min():.3f} "
              f"mean {ratio.mean():.3f} max {ratio.max():.3f}")
        if wrong > limit:
            print(f"FAIL {case[0]}: {wrong:.4f} of passes judged wrongly, limit {limit}")
            failed = True
        if truth[0]:
            both = np.count_nonzero((seen[1:] == 0) & (seen[:-1] == 0))
            print(f"METRIC {case[0]} misses_in_a_row {both}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
