#!/usr/bin/env python3
# =============================================================================
# check.py : integer offset search results against the generated offsets
# =============================================================================
import os
import sys


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "cases.txt")) as handle:
        count = int(handle.readline())
        cases = [list(map(int, handle.readline().split())) for _ in range(count)]
    with open(os.path.join(outdir, "result.txt")) as handle:
        rows = [list(map(int, line.split())) for line in handle if line.strip()]
    if len(rows) != count:
        print(f"FAIL {len(rows)} results for {count} cases")
        sys.exit(1)
    correct = 0
    for (index, _mode, _bins, expected, fail), row in zip(cases, rows):
        done, offset, failed, pulses, word = row[1:]
        if fail:
            good = done == 1 and failed == 1 and pulses == 0
        else:
            good = (done == 1 and failed == 0 and pulses == 1 and offset == expected
                    and word == -expected * 65536)
        print(f"METRIC case{index}_offset {offset if not failed else 'fail'}")
        if not good:
            print(f"FAIL case {index}: done {done} offset {offset} fail {failed} pulses {pulses}")
        correct += good
    print(f"METRIC int_search_correct_cases {correct}/{count}")
    sys.exit(0 if correct == count else 1)


if __name__ == "__main__":
    main()
