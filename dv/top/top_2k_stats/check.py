#!/usr/bin/env python3
# =============================================================================
# check.py : RS statistics windows against reedsolo on the decoded bits
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import numpy as np  # noqa: E402

from model import outer, tables  # noqa: E402

NAME = "top_2k_stats"


def main():
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    outdir = sys.argv[1]
    try:
        seed = tables.load_tables(os.path.join(ROOT, "dv", "tests", "cases")).dispersal_seed
        with open(os.path.join(outdir, "decoded.txt")) as handle:
            text = handle.read().strip()

        # Every restart starts a new stream, as it restarts the outer decoder
        packets = []
        for segment in text.split("R"):
            if segment:
                bits = np.frombuffer(segment.encode(), dtype=np.uint8) - ord("0")
                packets += outer.decode_stream(bits, seed)
        rows = [(p["corrected"], p["corrected_bits"], int(p["error"])) for p in packets]

        windows = []
        with open(os.path.join(outdir, "stats.txt")) as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == "window":
                    windows.append([int(v) for v in fields[1:]])
        failures = []
        if not windows:
            failures.append("no statistics window read")
        for number, (_, _, rs_bytes, rs_bits, uncorrectable, count, _) in enumerate(windows, 1):
            found = False
            for first in range(0, len(rows) - count + 1):
                run = np.array(rows[first:first + count]).sum(axis=0) if count else np.zeros(3)
                if list(run) == [rs_bytes, rs_bits, uncorrectable]:
                    found = True
                    break
            print(f"METRIC {NAME} window {number} rs_bytes {rs_bytes} rs_bits {rs_bits} "
                  f"uncorrectable {uncorrectable} packets {count} matched {int(found)}")
            if not found:
                failures.append(f"window {number} matches no run of {count} packets")
        print(f"METRIC {NAME} model_packets {len(rows)} corrected_bytes "
              f"{sum(r[0] for r in rows)} uncorrectable {sum(r[2] for r in rows)}")
        for text in failures:
            print(f"FAIL {NAME}: {text}")
        return 1 if failures else 0
    except Exception as error:  # a window that cannot be checked fails
        print(f"FAIL {NAME}: {type(error).__name__}: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
