#!/usr/bin/env python3
# =============================================================================
# gen.py : acquisition timing, guard and fractional offset cases
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ofdm  # noqa: E402

RMS = 2048.0
FILL = 8192 + 2048


def make_case(outdir, index, rng, mode, guard, start, auto=1, echo_delay=0, echo_gain=0.0,
              offset=0.0, snr_db=25.0, confirm=2, avg_log2=2, symbols=None, edge_frac=205):
    nu = ofdm.NU[mode]
    ng = nu // ofdm.GUARD_DIV[guard]
    period = nu + ng
    if symbols is None:
        need = FILL + 10240 * (2 if auto else 0) + period * (confirm + 3 + 2 ** avg_log2)
        symbols = need // period + 3
    cells = ofdm.carrier_cells(mode, symbols, rng)
    clean = ofdm.modulate(mode, guard, cells)
    signal = ofdm.channel(clean, rng, echo_delay, echo_gain, snr_db, offset, nu)
    signal = signal[start:]
    re, im = ofdm.quantize(signal, RMS)
    name = f"case{index}.hex"
    ofdm.write_samples(os.path.join(outdir, name), re, im)
    # First useful sample of the direct path, in stream sample numbers
    true_start = (ng - start) % period
    frac_word = int(np.round(-offset * 65536))
    frac_word = (frac_word + 32768) % 65536 - 32768
    return [index, len(re), auto, mode, guard, edge_frac, confirm, 24, avg_log2,
            true_start, period, frac_word, 0]


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(11)
    rows = []
    index = 0
    # Auto-detected 2K, every guard, single path
    for guard in range(4):
        rows.append(make_case(outdir, index, rng, 0, guard, start=137 + 300 * guard, offset=0.21))
        index += 1
    # 0 dB echo at exactly the guard length
    rows.append(make_case(outdir, index, rng, 0, 3, start=900, echo_delay=512, echo_gain=np.exp(1j),
                          offset=-0.3))
    index += 1
    # Plateau that wraps 200 samples after its start, then a sweep of start phases
    for start in (199, 0, 350, 700, 1100, 1500, 1900, 2300, 2450):
        rows.append(make_case(outdir, index, rng, 0, 3, start=start, auto=0, echo_delay=461,
                              echo_gain=np.exp(2j), offset=0.1))
        index += 1
    # Exactly half a spacing
    rows.append(make_case(outdir, index, rng, 0, 2, start=55, auto=0, offset=0.5, avg_log2=3))
    index += 1
    rows.append(make_case(outdir, index, rng, 0, 1, start=1000, auto=0, offset=-0.5, avg_log2=3))
    index += 1
    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(rows)}\n")
        for row in rows:
            handle.write(" ".join(str(int(v)) for v in row) + "\n")


if __name__ == "__main__":
    main()
