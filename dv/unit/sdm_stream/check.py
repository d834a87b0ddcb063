#!/usr/bin/env python3
# =============================================================================
# check.py : compare demapper pairs with the reference
# =============================================================================

import os
import sys

import numpy as np


def load(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 5:
                raise ValueError(f"{path}:{number}: expected 5 fields")
            rows.append([int(v) for v in fields])
    return np.array(rows, dtype=np.int64).reshape(-1, 5)


def main():
    outdir = sys.argv[1]
    expected = load(os.path.join(outdir, "expected_pairs.txt"))
    actual = load(os.path.join(outdir, "pairs_out.txt"))
    print(f"METRIC pairs {actual.shape[0]}")
    print(f"METRIC expected_pairs {expected.shape[0]}")
    if actual.shape != expected.shape:
        print("FAIL: pair count differs")
        return 1

    flags = (0, 3, 4)
    flag_errors = int(np.sum(np.any(actual[:, flags] != expected[:, flags], axis=1)))
    live = expected[:, 3:5] == 0
    error = np.abs(actual[:, 1:3] - expected[:, 1:3])
    erased_nonzero = int(np.sum((~live) & (actual[:, 1:3] != 0)))
    print(f"METRIC flag_errors {flag_errors}")
    print(f"METRIC soft_max_error {int(error.max()) if error.size else 0}")
    print(f"METRIC soft_exact_fraction {float(np.mean(error[live] == 0)):.6f}")
    print(f"METRIC erased_nonzero {erased_nonzero}")
    print(f"METRIC restarts {int(actual[:, 0].sum())}")
    if flag_errors or erased_nonzero or (error.size and error.max() > 1):
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
