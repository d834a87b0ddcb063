#!/usr/bin/env python3
# =============================================================================
# check.py : Doppler readouts against the coherence model
# =============================================================================
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import doppler_loop  # noqa: E402
sys.path.insert(0, os.path.join(HERE, "..", ".."))
from model import doppler_readout  # noqa: E402

PROD_SHIFT = 8
PASS_SHIFT = 8
# A reading may differ from the model by this fraction plus this many LSB,
# for the table steps and the 16-bit normalization of the sums
TOLERANCE = 0.01
FLOOR = 32
BASEBAND_RATE = 64e6 / 7


def lag_sum(new_re, new_im, old_re, old_im):
    re = (new_re * old_re + new_im * old_im) >> PROD_SHIFT
    im = (new_im * old_re - new_re * old_im) >> PROD_SHIFT
    return int(re.sum()), int(im.sum())


def reference(name, avg_log2, clear_after, taken, re, im, steps, inverses):
    """Readouts of the floating-point reference with the descriptor's gain
    steps taken out, the passes before a clear and those after it apart."""
    pilots = np.array(re, dtype=np.float64) + 1j * np.array(im, dtype=np.float64)
    taken = np.array(taken, dtype=bool)
    factors = doppler_readout.gain_factors(steps, inverses)
    if clear_after < 0:
        spans = [(len(pilots), 0)]
    else:
        spans = [(clear_after, 0), (len(pilots), clear_after + 1)]
    expected = []
    for end, first in spans:
        for last, spread, _ in doppler_readout.readouts(pilots[:end], taken[:end], avg_log2,
                                                        first, factors):
            expected.append((name, last, spread))
    return expected


def model(cases_path):
    """Readouts of the datasheet rule, with the spread from the exact Jakes
    ratio, or of the floating-point reference where the descriptor carries
    gain steps."""
    expected = []
    with open(cases_path) as handle:
        count = int(handle.readline())
        for _ in range(count):
            name, avg_log2, passes, pilots, clear_after = handle.readline().split()
            avg_log2, passes, pilots, clear_after = (int(avg_log2), int(passes), int(pilots),
                                                     int(clear_after))
            rows = [np.array(handle.readline().split(), dtype=np.int64) for _ in range(passes)]
            taken = [int(row[0]) for row in rows]
            steps = [int(row[1]) for row in rows]
            inverses = [int(row[2]) for row in rows]
            re = [row[3::2] for row in rows]
            im = [row[4::2] for row in rows]
            if any(steps):
                expected += reference(name, avg_log2, clear_after, taken, re, im, steps,
                                      inverses)
                continue
            block = np.zeros(4, dtype=np.int64)
            filled = 0
            previous = False
            for symbol in range(passes):
                # The clear comes before the commit of its pass
                if symbol == clear_after:
                    block[:] = 0
                    filled = 0
                    previous = False
                if taken[symbol] and previous and symbol >= 2:
                    one = lag_sum(re[symbol], im[symbol], re[symbol - 1], im[symbol - 1])
                    two = lag_sum(re[symbol], im[symbol], re[symbol - 2], im[symbol - 2])
                    block += np.array([v >> PASS_SHIFT for v in one + two], dtype=np.int64)
                    filled += 1
                    if filled == 2 ** avg_log2:
                        c1 = complex(block[0], block[1])
                        c2 = complex(block[2], block[3])
                        loss = 1 - abs(c2) ** 2 / abs(c1) ** 2 if abs(c1) else 0.0
                        spread = float(doppler_loop.spread_from_ratio(np.array([loss]))[0])
                        expected.append((name, symbol, spread))
                        block[:] = 0
                        filled = 0
                previous = bool(taken[symbol])
    return expected


def main():
    outdir = sys.argv[1]
    expected = model(os.path.join(outdir, "cases.txt"))
    seen = []
    with open(os.path.join(outdir, "result.txt")) as handle:
        for line in handle:
            name, symbol, spread = line.split()
            seen.append((name, int(symbol), int(spread)))
    failed = False
    if len(seen) != len(expected):
        print(f"FAIL {len(seen)} readouts for {len(expected)} in the model")
        sys.exit(1)
    worst = 0.0
    by_case = {}
    for (name, symbol, spread), (model_name, model_symbol, model_spread) in zip(seen, expected):
        if name != model_name or symbol != model_symbol:
            print(f"FAIL readout of {name} pass {symbol}, model at {model_name} pass {model_symbol}")
            failed = True
            continue
        error = abs(spread - model_spread)
        limit = TOLERANCE * model_spread + FLOOR
        worst = max(worst, error)
        if error > limit:
            print(f"FAIL {name} pass {symbol}: spread {spread} against model {model_spread:.0f}")
            failed = True
        by_case.setdefault(name, []).append((spread, model_spread))
    for name, values in by_case.items():
        rtl = np.array([v[0] for v in values])
        ref = np.array([v[1] for v in values])
        print(f"METRIC {name} readouts {len(values)} mean {rtl.mean():.0f} model {ref.mean():.0f} "
              f"worst_diff {np.abs(rtl - ref).max():.0f}")
    print(f"METRIC worst_diff_lsb {worst:.0f}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
