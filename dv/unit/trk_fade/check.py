#!/usr/bin/env python3
# =============================================================================
# check.py : loop hold through a fade against the closed-loop model
# =============================================================================
import os
import sys

import numpy as np

NCO_TOLERANCE = 16          # NCO LSB, model against device per window
SFO_TOLERANCE = 8           # sampling word LSB
LOCK_TOLERANCE = 1          # windows
SETTLED_AFTER = 60          # windows after the fade before the words are judged
NCO_BIAS_LIMIT = 16
SFO_BIAS_LIMIT = 8


def main():
    outdir = sys.argv[1]
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen  # noqa: F401
    from gen import loops
    first, count = loops.FADE
    back = first + count
    model = np.loadtxt(os.path.join(outdir, "model.txt"), dtype=np.int64, ndmin=2)
    result = np.loadtxt(os.path.join(outdir, "result.txt"), dtype=np.int64, ndmin=2)
    symbols = model.shape[0]
    if result.shape[0] < symbols:
        print(f"FAIL {result.shape[0]} windows recorded for {symbols}")
        sys.exit(1)
    result = result[:symbols]
    failed = False

    nco_diff = np.abs(result[:, 1] - model[:, 1])
    sfo_diff = np.abs(result[:, 2] - model[:, 2])
    print(f"METRIC nco_vs_model_max_lsb {nco_diff.max()}")
    print(f"METRIC sfo_vs_model_max_lsb {sfo_diff.max()}")
    if nco_diff.max() > NCO_TOLERANCE or sfo_diff.max() > SFO_TOLERANCE:
        window = int(np.argmax(np.maximum(nco_diff, sfo_diff)))
        print(f"FAIL words {result[window, 1:3].tolist()} against model "
              f"{model[window, 1:3].tolist()} in window {window}")
        failed = True

    # Words held from the first noise pass until the first update after it
    held = slice(first + 1, back + 5)
    for column, name in ((1, "NCO"), (2, "sampling")):
        values = np.unique(result[held, column])
        print(f"METRIC {name}_words_in_fade {len(values)}")
        if len(values) != 1:
            print(f"FAIL {name} word moved during the fade: {values.tolist()}")
            failed = True

    # Lock bits: clear through the hold, back near the model's window
    for column, name in ((3, "carrier"), (4, "sampling")):
        seen = result[:, column]
        expected = model[:, column]
        fall = first + int(np.argmax(seen[first:] == 0))
        fall_model = first + int(np.argmax(expected[first:] == 0))
        relock = back + int(np.argmax(seen[back:] == 1)) if np.any(seen[back:] == 1) else -1
        relock_model = back + int(np.argmax(expected[back:] == 1))
        print(f"METRIC {name}_lock_fall_window {fall} model {fall_model}")
        print(f"METRIC {name}_relock_window {relock} model {relock_model} "
              f"({relock - back} after the signal returns)")
        if not np.all(seen[first:first + 2] == 1):
            print(f"FAIL {name} not locked when the fade starts")
            failed = True
        if abs(fall - fall_model) > LOCK_TOLERANCE or np.any(seen[fall:back + 4] == 1):
            print(f"FAIL {name} lock not clear through the fade")
            failed = True
        if relock < 0 or abs(relock - relock_model) > LOCK_TOLERANCE:
            print(f"FAIL {name} relock in window {relock}, model {relock_model}")
            failed = True

    # Words on the true offsets after the relock
    begin = back + SETTLED_AFTER
    nco_bias = np.mean(result[begin:, 1] - model[begin:, 5])
    sfo_bias = np.mean(result[begin:, 2] - model[begin:, 6])
    print(f"METRIC nco_bias_after_fade_lsb {nco_bias:.2f}")
    print(f"METRIC sfo_bias_after_fade_lsb {sfo_bias:.2f}")
    if abs(nco_bias) > NCO_BIAS_LIMIT or abs(sfo_bias) > SFO_BIAS_LIMIT:
        print("FAIL words do not return to the true offsets after the fade")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
