#!/usr/bin/env python3
# =============================================================================
# gen.py : reciprocal stimulus over the full input range
# =============================================================================

import os
import sys

import numpy as np

CASES = 20000


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(11)

    # edges, every power of two and its neighbours, then log-uniform values
    edges = [1, 2, 3, 0xFFFFFFFF, 0xFFFFFFFE, 0x80000000, 0x7FFFFFFF, 0xFFFF8000, 0xFFFF7FFF]
    for bit in range(32):
        for delta in (-1, 0, 1):
            value = (1 << bit) + delta
            if 1 <= value <= 0xFFFFFFFF:
                edges.append(value)
    exponent = rng.uniform(0.0, 32.0, CASES - len(edges))
    values = np.clip(np.floor(2.0 ** exponent), 1, 0xFFFFFFFF).astype(np.uint64)
    values = np.concatenate([np.array(edges, dtype=np.uint64), values])

    with open(os.path.join(outdir, "recip_in.hex"), "w") as handle:
        for value in values:
            handle.write(f"{int(value):08x}\n")
    with open(os.path.join(outdir, "recip_count.txt"), "w") as handle:
        handle.write(f"{len(values)}\n")


if __name__ == "__main__":
    main()
