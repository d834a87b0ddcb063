#!/usr/bin/env python3
# =============================================================================
# check.py : re-acquisition and fit wait against their models
# =============================================================================
import os
import sys

import numpy as np


def main():
    outdir = sys.argv[1]
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=2)
    if result.shape[0] != model.shape[0]:
        print(f"FAIL {result.shape[0]} updates recorded for {model.shape[0]}")
        sys.exit(1)
    failed = False
    for column, name, model_column in ((0, "lock", 0), (1, "integrator", 1), (2, "output", 2),
                                       (3, "reacquiring", 4)):
        mismatch = np.nonzero(result[:, column] != model[:, model_column])[0]
        if len(mismatch):
            update = int(mismatch[0])
            print(f"FAIL {name} {result[update, column]} against model "
                  f"{model[update, model_column]} at update {update}")
            failed = True

    # Rows must include acquisition gains under a held lock, or they prove
    # nothing about the re-acquisition
    held = int(np.count_nonzero((model[:, 0] == 1) & (model[:, 3] == 1)))
    falls = int(np.count_nonzero(np.diff(model[:, 0]) < 0))
    settling = int(np.count_nonzero((model[:, 4] == 1) & (model[:, 3] == 0)))
    print(f"METRIC updates {len(model)} locked_on_acquisition_gains {held} lock_falls {falls} "
          f"reported_on_tracking_gains {settling}")
    if held == 0 or falls == 0 or settling == 0:
        print("FAIL rows without a re-acquisition under lock, a fall or a settling report")
        failed = True

    # Guard fit wait, slot by slot
    fit_model = np.loadtxt(os.path.join(outdir, "fit_model.txt"), dtype=np.int64, ndmin=2)
    fit_result = np.loadtxt(os.path.join(outdir, "fit_result.txt"), dtype=np.int64, ndmin=2)
    if fit_result.shape != fit_model.shape:
        print(f"FAIL {fit_result.shape[0]} fit slots recorded for {fit_model.shape[0]}")
        sys.exit(1)
    for column, name in ((0, "re-acquisitions"), (1, "wait report")):
        mismatch = np.nonzero(fit_result[:, column] != fit_model[:, column])[0]
        if len(mismatch):
            slot = int(mismatch[0])
            print(f"FAIL fit wait {name} {fit_result[slot, column]} against model "
                  f"{fit_model[slot, column]} at slot {slot}, {len(mismatch)} slots differ")
            failed = True
    starts = int(fit_model[:, 0].sum())
    reported = int(np.count_nonzero(fit_model[:, 1]))
    print(f"METRIC fit_slots {len(fit_model)} fit_reacquisitions {starts} "
          f"fit_wait_slots {reported}")
    if starts == 0 or reported == 0:
        print("FAIL fit slots without a re-acquisition or a reported wait")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
