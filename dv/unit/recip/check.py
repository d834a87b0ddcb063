#!/usr/bin/env python3
# =============================================================================
# check.py : reciprocal against numpy
# =============================================================================

import os
import sys

import numpy as np

# Worst relative error allowed, 2^-14
REL_LIMIT = 2.0 ** -14


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "recip_in.hex")) as handle:
        values = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.float64)
    mant = []
    shift = []
    with open(os.path.join(outdir, "recip_out.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 2:
                print(f"unparsed line: {line!r}")
                return 1
            mant.append(int(fields[0]))
            shift.append(int(fields[1]))
    if len(mant) != len(values):
        print(f"output count {len(mant)} against {len(values)} inputs")
        return 1

    result = np.array(mant, dtype=np.float64) * 2.0 ** (-np.array(shift, dtype=np.float64))
    relative = np.abs(result * values - 1.0)
    worst = float(relative.max())
    rms = float(np.sqrt(np.mean(relative ** 2)))
    print(f"METRIC recip_rel_err_max {worst:.3e}")
    print(f"METRIC recip_rel_err_rms {rms:.3e}")
    print(f"METRIC recip_rel_err_max_db {20 * np.log10(worst):.1f}")
    if worst > REL_LIMIT:
        index = int(np.argmax(relative))
        print(f"worst input {int(values[index]):#x} gives {mant[index]} * 2^-{shift[index]}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
