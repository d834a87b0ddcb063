#!/usr/bin/env python3
# =============================================================================
# check.py : correlator centroid against the mean delay of the channel
# =============================================================================
import os
import sys

# Half the smallest gap between readings in the sweep (0.2 P for a first path
# 6 dB down, 137 samples), less the default margin of 16 samples
TOLERANCE = 48      # samples


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "expect.txt")) as handle:
        cases = [line.split() for line in handle if line.strip()]
    with open(os.path.join(outdir, "result.txt")) as handle:
        rows = [line.split() for line in handle if line.strip()]
    errors = []
    for index, (name, true_start, mean, period, ng, reports) in enumerate(cases):
        true_start, mean = int(true_start), float(mean)
        period, ng, reports = int(period), int(ng), int(reports)
        timing = [int(r[2]) for r in rows if r[0] == "timing" and int(r[1]) == index]
        seen = [int(r[2]) for r in rows if r[0] == "centroid" and int(r[1]) == index]
        if len(timing) != 1:
            errors.append(f"{name}: {len(timing)} timing reports")
            continue
        # Mean delay after the window start, in the frame about Ng/2
        low = ng / 2 - period / 2
        expected = (true_start + mean - timing[0] - low) % period + low
        if len(seen) < reports:
            errors.append(f"{name}: {len(seen)} centroids for {reports}")
        for number, value in enumerate(seen):
            error = value - expected
            print(f"METRIC acq_reading {name} centroid {number} {value} expected "
                  f"{expected:.1f} error {error:.1f}")
            if abs(error) > TOLERANCE:
                errors.append(f"{name}: centroid {number} {value} against {expected:.1f}")
    # Single taps in 8K, at least one centroid each and every one exact
    with open(os.path.join(outdir, "direct_expect.txt")) as handle:
        direct = [line.split() for line in handle if line.strip()]
    for index, (shift, delay, expected) in enumerate(direct):
        seen = [int(r[2]) for r in rows if r[0] == "direct" and int(r[1]) == index]
        if not seen:
            errors.append(f"8k shift {shift}: no centroid")
        for number, value in enumerate(seen):
            print(f"METRIC acq_reading 8k_shift_{shift} centroid {number} {value} "
                  f"expected {expected}")
            if value != int(expected):
                errors.append(f"8k shift {shift} delay {delay}: centroid {value} against {expected}")
    for line in errors:
        print(line)
    print("check: " + ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
