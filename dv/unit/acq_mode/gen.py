#!/usr/bin/env python3
# =============================================================================
# gen.py : 8K mode detection and mode-change monitor cases
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing"))
import ofdm  # noqa: E402
from gen import RMS, make_case  # noqa: E402


def mode_change_case(outdir, index, rng):
    """2K guard 1/4 until well after the decision, then 2K guard 1/16."""
    first = ofdm.modulate(0, 3, ofdm.carrier_cells(0, 24, rng))
    second = ofdm.modulate(0, 1, ofdm.carrier_cells(0, 18, rng))
    signal = ofdm.channel(np.concatenate([first, second]), rng, snr_db=25.0, offset=0.15)
    re, im = ofdm.quantize(signal[300:], RMS)
    ofdm.write_samples(os.path.join(outdir, f"case{index}.hex"), re, im)
    period = 2560
    true_start = (512 - 300) % period
    return [index, len(re), 1, 0, 3, 205, 2, 24, 0, true_start, period, int(round(-0.15 * 65536)), 1]


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(23)
    rows = [
        make_case(outdir, 0, rng, 1, 3, start=3000, offset=-0.27, snr_db=20.0, avg_log2=0),
        make_case(outdir, 1, rng, 1, 0, start=777, offset=0.4, snr_db=20.0, avg_log2=0),
        make_case(outdir, 2, rng, 1, 2, start=5000, auto=0, echo_delay=1024, echo_gain=np.exp(0.5j),
                  offset=0.05, snr_db=20.0, avg_log2=0),
    ]
    rows.append(mode_change_case(outdir, 3, rng))
    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(rows)}\n")
        for row in rows:
            handle.write(" ".join(str(int(v)) for v in row) + "\n")


if __name__ == "__main__":
    main()
