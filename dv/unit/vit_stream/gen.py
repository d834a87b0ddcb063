#!/usr/bin/env python3
# =============================================================================
# gen.py : coded pairs and reference decoding for the Viterbi test
# =============================================================================

import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
DV = os.path.normpath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, DV)

from model.viterbi import viterbi_decode as team_decode  # noqa: E402

SEED = 11
SOFT_SCALE = 4.0          # soft LSB is a quarter of the noiseless amplitude
PUNCTURE = {
    "1/2": ((1,), (1,)),
    "2/3": ((1, 0), (1, 1)),
    "3/4": ((1, 0, 1), (1, 1, 0)),
    "5/6": ((1, 0, 1, 0, 1), (1, 1, 0, 1, 0)),
    "7/8": ((1, 0, 0, 0, 1, 0, 1), (1, 1, 1, 1, 0, 1, 0)),
}

# (rate, information bits, noise sigma or None)
SEGMENTS = [
    ("1/2", 3000, None),
    ("2/3", 2000, None),
    ("3/4", 2000, None),
    ("5/6", 2000, None),
    ("7/8", 2000, None),
    ("1/2", 12000, 0.82),
    ("2/3", 12000, 0.62),
    ("3/4", 12000, 0.57),
    ("5/6", 12000, 0.5),
    ("7/8", 12000, 0.47),
]

# Noiseless segment with a run of fully erased pairs, as a tuner step gives
ERASED_SEGMENT = ("2/3", 3000, None)
ERASED_STEPS = (1203, 1617)
ERASE_MARGIN = 64

# Sent after a flush, with no restart flag on its first pair
FLUSH_SEGMENT = ("3/4", 1500, None)


# -----------------------------------------------------------------------------
# Encoder, 171 and 133 octal with the newest bit on the octal MSB tap
# -----------------------------------------------------------------------------
def encode(bits):
    register = 0
    x = np.zeros(len(bits), dtype=np.int64)
    y = np.zeros(len(bits), dtype=np.int64)
    for index, bit in enumerate(bits):
        register = ((register >> 1) | (int(bit) << 6)) & 0x7F
        x[index] = bin(register & 0o171).count("1") & 1
        y[index] = bin(register & 0o133).count("1") & 1
    return x, y


def puncture_mask(rate, steps):
    x_row, y_row = PUNCTURE[rate]
    period = len(x_row)
    keep_x = np.array([x_row[i % period] for i in range(steps)], dtype=bool)
    keep_y = np.array([y_row[i % period] for i in range(steps)], dtype=bool)
    return keep_x, keep_y


def quantize(code, sigma, rng):
    amplitude = 2.0 * code - 1.0
    if sigma is not None:
        amplitude = amplitude + rng.normal(0.0, sigma, code.size)
    return np.clip(np.round(amplitude * SOFT_SCALE), -15, 15).astype(np.int64)


# -----------------------------------------------------------------------------
# Own reference decoder, maximum likelihood over the whole run
# -----------------------------------------------------------------------------
def reference_decode(soft_x, soft_y):
    states = np.arange(64)
    # Transition from state s with input u: register (u << 6) | s, next (u << 5) | (s >> 1)
    code_x = np.zeros((64, 2), dtype=np.int64)
    code_y = np.zeros((64, 2), dtype=np.int64)
    for state in range(64):
        for bit in range(2):
            register = (bit << 6) | state
            code_x[state, bit] = bin(register & 0o171).count("1") & 1
            code_y[state, bit] = bin(register & 0o133).count("1") & 1
    # Predecessors of destination d: (d & 31) << 1 | b for b in 0, 1
    pred = np.stack([((states & 31) << 1), ((states & 31) << 1) | 1], axis=1)
    inputs = states >> 5
    sign_x = 2 * code_x[pred, inputs[:, None]] - 1
    sign_y = 2 * code_y[pred, inputs[:, None]] - 1
    metric = np.zeros(64)
    choices = np.zeros((len(soft_x), 64), dtype=np.int8)
    for step in range(len(soft_x)):
        candidate = metric[pred] + sign_x * soft_x[step] + sign_y * soft_y[step]
        pick = (candidate[:, 1] > candidate[:, 0]).astype(np.int8)
        metric = candidate[states, pick]
        choices[step] = pick
    state = int(np.argmax(metric))
    bits = np.zeros(len(soft_x), dtype=np.int64)
    for step in range(len(soft_x) - 1, -1, -1):
        bits[step] = state >> 5
        state = ((state & 31) << 1) | int(choices[step, state])
    return bits


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)

    records = []
    with open(os.path.join(outdir, "pairs.txt"), "w") as handle:
        plan = SEGMENTS + [ERASED_SEGMENT, FLUSH_SEGMENT]
        for number, (rate, count, sigma) in enumerate(plan):
            after_flush = number == len(plan) - 1
            erased = np.zeros(count, dtype=bool)
            if (rate, count, sigma) == ERASED_SEGMENT and not after_flush:
                erased[ERASED_STEPS[0]:ERASED_STEPS[1]] = True
            bits = rng.integers(0, 2, count)
            x, y = encode(bits)
            keep_x, keep_y = puncture_mask(rate, count)
            keep_x &= ~erased
            keep_y &= ~erased
            soft_x = np.where(keep_x, quantize(x, sigma, rng), 0)
            soft_y = np.where(keep_y, quantize(y, sigma, rng), 0)
            for step in range(count):
                handle.write(f"{int(step == 0 and not after_flush)} {soft_x[step]} {soft_y[step]} "
                             f"{int(not keep_x[step])} {int(not keep_y[step])} "
                             f"{int(step == 0 and after_flush)}\n")

            # Channel errors seen by hard decisions, soft > 0 reads as 1
            wrong_x = keep_x & ((soft_x > 0).astype(np.int64) != x)
            wrong_y = keep_y & ((soft_y > 0).astype(np.int64) != y)

            own = reference_decode(soft_x, soft_y)
            record = {
                "rate": rate, "steps": count, "noisy": sigma is not None,
                "after_flush": after_flush,
                "erased": ERASED_STEPS if erased.any() else None,
                "bits": bits.tolist(),
                "own_errors": int(np.sum(own != bits)),
                "own_bits": own.tolist(),
                "channel_errors_x": wrong_x.astype(int).tolist(),
                "channel_errors_y": wrong_y.astype(int).tolist(),
                "kept_x": keep_x.astype(int).tolist(),
                "kept_y": keep_y.astype(int).tolist(),
                "soft_x": soft_x.tolist(), "soft_y": soft_y.tolist(),
            }
            pairs = np.stack([soft_x, soft_y], axis=1).astype(np.float64)
            erasures = np.stack([~keep_x, ~keep_y], axis=1)
            team = team_decode(pairs, erasures, start_state=None)
            record["team_errors"] = int(np.sum(team != bits))
            record["team_bits"] = [int(v) for v in team]
            records.append(record)

    with open(os.path.join(outdir, "reference.json"), "w") as handle:
        json.dump({"segments": records, "window_log2": 10}, handle)
    # A run of S steps is decoded in traces of 64 once it holds 248 steps, and
    # its undecoded tail is dropped at the next restart.
    expected = 0
    with open(os.path.join(outdir, "expected_bits.txt"), "w") as handle:
        for record in records:
            traces = (record["steps"] - 248) // 64 + 1 if record["steps"] >= 248 else 0
            for index in range(64 * traces):
                near = 0
                if record["erased"]:
                    first, last = record["erased"]
                    near = int(first - ERASE_MARGIN <= index <= last + ERASE_MARGIN)
                noisy = int(record["noisy"]) or near
                handle.write(f"{int(index == 0)} {record['bits'][index]} {noisy} {near}\n")
                expected += 1
    with open(os.path.join(outdir, "summary.txt"), "w") as handle:
        handle.write(f"{sum(r['steps'] for r in records)} {expected} 10\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
