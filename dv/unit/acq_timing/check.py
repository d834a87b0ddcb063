#!/usr/bin/env python3
# =============================================================================
# check.py : acquisition timing and fractional offset figures
# =============================================================================
import os
import sys

import numpy as np


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "cases.txt")) as handle:
        count = int(handle.readline())
        cases = [list(map(int, handle.readline().split())) for _ in range(count)]
    results = np.loadtxt(os.path.join(outdir, "result.txt"), ndmin=2).astype(np.int64)
    if len(results) != count:
        print(f"FAIL {len(results)} results for {count} cases")
        sys.exit(1)
    failed = False
    timing_errors = []
    frac_errors = []
    for case, row in zip(cases, results):
        if row[1] < 0:
            print(f"FAIL case {case[0]} made no decision")
            failed = True
            continue
        nu = 8192 if case[3] else 2048
        period = case[10]
        error = (row[1] - case[9] + period // 2) % period - period // 2
        frac = (row[4] - case[11] + 32768) % 65536 - 32768
        timing_errors.append(error / nu)
        frac_errors.append(frac / 65536)
        print(f"METRIC case{case[0]}_timing_error_samples {error}")
        print(f"METRIC case{case[0]}_frac_error_spacings {frac / 65536:.5f}")
        print(f"METRIC case{case[0]}_decision_samples {row[6]}")
        if abs(error) > nu // 24:
            print(f"FAIL case {case[0]} timing error {error} beyond Nu/24")
            failed = True
        if row[2] != case[3] or row[3] != case[4]:
            print(f"FAIL case {case[0]} mode {row[2]} guard {row[3]}")
            failed = True
        if abs(frac) > 1966:
            print(f"FAIL case {case[0]} fractional error {frac / 65536:.4f} spacings")
            failed = True
    if timing_errors:
        print(f"METRIC timing_error_max_nu {np.max(np.abs(timing_errors)):.5f}")
        print(f"METRIC frac_error_max_spacings {np.max(np.abs(frac_errors)):.5f}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
