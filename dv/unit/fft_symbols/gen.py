#!/usr/bin/env python3
# =============================================================================
# gen.py : FFT windows, plan and numpy expected bins
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.normpath(os.path.join(HERE, "..", "..", "tests", "cases"))

NU = {0: 2048, 1: 8192}
K = {0: 1705, 1: 6817}
CP_COUNT = {0: 45, 1: 177}
SCALE_SHIFT = {0: 5, 1: 6}
CELL_UNIT = 4096
PILOT_BOOST = 4.0 / 3.0
GUARD_1_32 = {0: 64, 1: 256}
FULL_SCALE = 32767
SEED = 7

# 2K and 8K symbols back to back at the fastest window rate with guard 1/32,
# one of each mode with the widened pre-pass. Then 2K windows at twice the
# allowed rate, so every second one completes while its predecessor is still
# read and is dropped. Flushes at rest and in mid-transform, and a gap in the
# sequence numbers, check seq_break. A reset in mid carrier pass cuts a symbol.
# The first window after reset and after each flush has seq 1, one more than
# the reset value, so only the reset state of the break flag marks it, and its
# first beat comes in the first clock after the flush or reset.
PLAN = [
    # window mode spacing gap wide emit seq_break seq
    # emit 0 never read, 1 read out, 2 cut in the carrier pass
    ("window", 0, 32, GUARD_1_32[0], 0, 1, 1, 1),
    ("window", 0, 32, GUARD_1_32[0], 1, 1, 0, 2),
    ("window", 0, 32, GUARD_1_32[0], 0, 1, 0, 3),
    ("window", 1, 32, GUARD_1_32[1], 0, 1, 0, 4),
    ("window", 1, 32, GUARD_1_32[1], 1, 1, 0, 5),
    # flush or reset: delay overrun_count_before
    ("flush", 260000, 0),
    ("window", 0, 16, 0, 0, 1, 1, 1),
    ("window", 0, 16, 0, 0, 0, 0, 2),
    ("window", 0, 16, 0, 0, 1, 1, 3),
    ("window", 0, 16, 0, 0, 0, 0, 4),
    ("window", 0, 16, 0, 0, 0, 0, 5),
    ("flush", 1000, 2),
    ("window", 0, 32, GUARD_1_32[0], 1, 1, 1, 1),
    ("window", 0, 32, GUARD_1_32[0], 0, 1, 1, 3),
    ("window", 0, 32, GUARD_1_32[0], 0, 1, 0, 4),
    ("window", 0, 32, GUARD_1_32[0], 0, 1, 0, 5),
    ("window", 1, 32, GUARD_1_32[1], 0, 1, 0, 6),
    ("window", 1, 32, GUARD_1_32[1], 1, 1, 0, 7),
    ("window", 1, 32, 0, 0, 2, 0, 8),
    ("reset", 40000, 0),
    ("window", 0, 32, GUARD_1_32[0], 0, 1, 1, 1),
    ("end", 0),
]

# Windows that stress the block scaling: a coherent tone that grows by the
# full factor in every stage, and full-scale uniform noise whose bins saturate.
# The tone peaks just below the output limit.
TONE_PEAK = 30000.0
TONE_BIN = 37
CONTENT = {15: "tone", 16: "full", 17: "tone"}


def read_hex(path):
    with open(path) as handle:
        return np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)


def write_hex(path, values):
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{int(value):04x}\n")


def own_positions(mode, rng):
    # Multiples of 3, ascending, spread over the band
    candidates = np.arange(0, K[mode], 3)
    chosen = rng.choice(candidates, CP_COUNT[mode], replace=False)
    return np.sort(chosen)


def positions(outdir, rng):
    lists = {}
    for mode, name in ((0, "cp_2k.hex"), (1, "cp_8k.hex")):
        path = os.path.join(CASES, name)
        values = read_hex(path) if os.path.exists(path) else own_positions(mode, rng)
        if (values.size != CP_COUNT[mode] or np.any(np.diff(values) <= 0)
                or np.any(values % 3) or values[-1] >= K[mode]):
            raise SystemExit(f"{name}: not a valid continual-pilot list")
        write_hex(os.path.join(outdir, name), values)
        lists[mode] = values
    return lists


def symbol_cells(mode, seq, cp, rng):
    carriers = np.arange(K[mode])
    levels = np.arange(-7, 8, 2) / np.sqrt(42.0)
    cells = rng.choice(levels, K[mode]) + 1j * rng.choice(levels, K[mode])
    pilots = ((carriers - 3 * (seq % 4)) % 12 == 0)
    pilots[cp] = True
    signs = rng.choice([-1.0, 1.0], K[mode])
    cells[pilots] = PILOT_BOOST * signs[pilots]
    return cells


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cp = positions(outdir, rng)

    samples = []
    kinds = []
    expected = {}
    with open(os.path.join(outdir, "plan.txt"), "w") as plan:
        for index, item in enumerate(PLAN):
            plan.write(" ".join(str(field) for field in item) + "\n")
            if item[0] != "window":
                continue
            mode, seq = item[1], item[7]
            nu = NU[mode]
            content = CONTENT.get(index, "symbol")
            if content == "tone":
                phase = 2.0 * np.pi * TONE_BIN * np.arange(nu) / nu
                amplitude = TONE_PEAK * 2.0 ** SCALE_SHIFT[mode] / nu
                time = amplitude * np.exp(1j * phase)
            elif content == "full":
                time = rng.integers(-FULL_SCALE, FULL_SCALE + 1, nu) + 1j * rng.integers(
                    -FULL_SCALE, FULL_SCALE + 1, nu)
            else:
                cells = symbol_cells(mode, seq, cp[mode], rng)
                spectrum = np.zeros(nu, dtype=complex)
                bins = (np.arange(K[mode]) - (K[mode] - 1) // 2) % nu
                spectrum[bins] = cells * CELL_UNIT * 2.0 ** SCALE_SHIFT[mode]
                time = np.fft.ifft(spectrum)
            re = np.round(time.real)
            im = np.round(time.imag)
            if max(np.max(np.abs(re)), np.max(np.abs(im))) > FULL_SCALE:
                raise SystemExit("window clips at 16 bits")
            words = ((re.astype(np.int64) & 0xFFFF) << 16) | (im.astype(np.int64) & 0xFFFF)
            samples.append(words)
            kinds.append(f"{index} {content}")
            expected[f"window{index}"] = np.fft.fft(re + 1j * im) * 2.0 ** -SCALE_SHIFT[mode]

    with open(os.path.join(outdir, "samples.hex"), "w") as handle:
        for word in np.concatenate(samples):
            handle.write(f"{int(word):08x}\n")
    np.savez(os.path.join(outdir, "expected.npz"), **expected)
    with open(os.path.join(outdir, "content.txt"), "w") as handle:
        handle.write("\n".join(kinds) + "\n")


if __name__ == "__main__":
    main()
