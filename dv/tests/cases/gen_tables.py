#!/usr/bin/env python3
# =============================================================================
# gen_tables.py : team configuration table sets for the tests
# =============================================================================
#
# Every table written here is the team's own construction. None of them is the
# broadcast standard's table. They only meet the constraints of "OFDM for
# Digital Broadcasting Applications", Chapter 3, section 3.4.1, so the tests
# exercise the same rules. The outputs are committed beside this script and are
# rewritten identically by running it again.

import os
import sys

import numpy as np

sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.normpath(os.path.join(HERE, "..", "..")))

from model.common import BITS_PER_CELL, BLOCK_CELLS, CP_CLASS_COUNT, K, NMAX, TPS_COUNT  # noqa: E402
from model.tables import check_tables, write_hex  # noqa: E402

SEED = 20240611

PILOT_SEED = 0x2D3
DISPERSAL_SEED = 0x4C1B
TPS_SYNC = 0x6B29

# -----------------------------------------------------------------------------
# H(q) generator settings
# -----------------------------------------------------------------------------
# Feedback taps of R' (bit numbers XORed into the top bit) and the wiring from
# R' bit to R bit. Both are checked for a full period before use.
HQ_SETTINGS = {
    "2k": {"bits": 10, "taps": (0, 2, 3, 8), "wiring": (6, 2, 9, 0, 4, 8, 1, 7, 3, 5)},
    "8k": {"bits": 12, "taps": (0, 3, 4, 7), "wiring": (4, 10, 1, 7, 11, 2, 8, 0, 5, 9, 3, 6)},
}

# -----------------------------------------------------------------------------
# Bit permutation settings
# -----------------------------------------------------------------------------
# DEMUX maps the position of a coded bit within a v-bit group to the stream e,
# and stream e is read at HE_MULT[e] * w + HE_ADD[e] modulo 126.
DEMUX = {"qpsk": (1, 0), "16qam": (2, 1, 3, 0), "64qam": (1, 4, 2, 5, 0, 3)}
HE_MULT = (1, 5, 11, 13, 17, 19)
HE_ADD = (0, 37, 74, 15, 52, 89)


# -----------------------------------------------------------------------------
# Continual pilots and TPS carriers
# -----------------------------------------------------------------------------
def pick_stratified(rng, candidates, count, extent):
    # One pick per equal slice of the band keeps the set spread.
    picks = []
    for index in range(count):
        low = index * extent / count
        high = (index + 1) * extent / count
        pool = [c for c in candidates if low <= c < high and c not in picks]
        picks.append(int(rng.choice(pool)))
    return picks


def continual_pilots(rng, mode):
    extent = K[mode]
    chosen = []
    for klass, count in enumerate(CP_CLASS_COUNT[mode]):
        candidates = np.arange(3 * klass, extent, 12)
        if klass == 0:
            inner = pick_stratified(rng, candidates[1:-1], count - 2, extent)
            chosen += [0, extent - 1] + inner
        else:
            chosen += pick_stratified(rng, candidates, count, extent)
    return np.sort(np.array(chosen))


def tps_carriers(rng, mode):
    extent = K[mode]
    candidates = np.array([k for k in range(extent) if k % 3 != 0])
    return np.sort(np.array(pick_stratified(rng, candidates, TPS_COUNT[mode], extent)))


# -----------------------------------------------------------------------------
# Symbol interleaver H(q)
# -----------------------------------------------------------------------------
def lfsr_period(bits, taps):
    state = 1
    for period in range(1, 1 << bits):
        feedback = 0
        for tap in taps:
            feedback ^= (state >> tap) & 1
        state = (state >> 1) | (feedback << (bits - 1))
        if state == 1:
            return period
    return 0


def symbol_interleaver(mode):
    settings = HQ_SETTINGS[mode]
    bits = settings["bits"]
    taps = settings["taps"]
    wiring = settings["wiring"]
    if lfsr_period(bits, taps) != (1 << bits) - 1:
        raise RuntimeError(f"H(q) feedback for {mode} is not maximal length")
    if sorted(wiring) != list(range(bits)):
        raise RuntimeError(f"H(q) wiring for {mode} is not a bit permutation")

    table = []
    state = 0
    step = 0
    while len(table) < NMAX[mode]:
        if step == 2:
            state = 1
        elif step > 2:
            feedback = 0
            for tap in taps:
                feedback ^= (state >> tap) & 1
            state = (state >> 1) | (feedback << (bits - 1))
        wired = 0
        for source, target in enumerate(wiring):
            wired |= ((state >> source) & 1) << target
        address = ((step % 2) << bits) | wired
        # Address skip, as in the reference generator
        if address < NMAX[mode]:
            table.append(address)
        step += 1
    return np.array(table)


# -----------------------------------------------------------------------------
# Bit permutations
# -----------------------------------------------------------------------------
def bit_permutation(constellation):
    width = BITS_PER_CELL[constellation]
    demux = DEMUX[constellation]
    position_of_stream = {stream: position for position, stream in enumerate(demux)}
    table = np.empty(BLOCK_CELLS * width, dtype=np.int64)
    for cell in range(BLOCK_CELLS):
        for bit in range(width):
            group = (HE_MULT[bit] * cell + HE_ADD[bit]) % BLOCK_CELLS
            table[cell * width + bit] = group * width + position_of_stream[bit]
    return table


# -----------------------------------------------------------------------------
# Bad set for the checker test
# -----------------------------------------------------------------------------
def bad_continual_pilots():
    # 45 pilots all on k = 0 mod 12, which gives the wrong data-cell count
    candidates = np.arange(0, K["2k"], 12)
    chosen = np.linspace(0, candidates.size - 1, 45).round().astype(int)
    return candidates[chosen]


def main(directory=HERE):
    os.makedirs(directory, exist_ok=True)
    rng = np.random.default_rng(SEED)
    for mode in ("2k", "8k"):
        write_hex(os.path.join(directory, f"cp_{mode}.hex"), continual_pilots(rng, mode), 4)
        write_hex(os.path.join(directory, f"tps_{mode}.hex"), tps_carriers(rng, mode), 4)
        write_hex(os.path.join(directory, f"hq_{mode}.hex"), symbol_interleaver(mode), 4)
    for constellation, name in (("qpsk", "perm_qpsk"), ("16qam", "perm_16qam"),
                                ("64qam", "perm_64qam")):
        write_hex(os.path.join(directory, f"{name}.hex"), bit_permutation(constellation), 3)
    write_hex(os.path.join(directory, "seeds.hex"), (PILOT_SEED, DISPERSAL_SEED, TPS_SYNC), 4)
    write_hex(os.path.join(directory, "bad_cp_2k.hex"), bad_continual_pilots(), 4)

    violations = check_tables(directory)
    for violation in violations:
        print(violation)
    return 1 if violations else 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:2]))
