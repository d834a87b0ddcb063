#!/usr/bin/env python3
# =============================================================================
# check.py : statistics windows rebuilt by the reference model
# =============================================================================

import json
import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import numpy as np  # noqa: E402
from scipy import signal  # noqa: E402

from model import outer, rx, tx  # noqa: E402
from model.common import CELL_UNIT, CODEWORD_BYTES, PUNCTURE, SYMBOLS_PER_FRAME  # noqa: E402
from model.viterbi import depuncture, viterbi_decode  # noqa: E402

NAME = "top_2k_stats"

# Decoded bits leave the Viterbi decoder in traces of 64 steps
TRACE_STEPS = 64

# Band around a half in which the demapper's rounding is not exact
SOFT_HALF_BAND = 0.020

# Steps at each end of a run that the whole-run decoder may decide otherwise
# than a decoder that sees the bits around them
EDGE_STEPS = 6
TAIL_STEPS = 400


def read_cells(path):
    """Matched symbols as (symbol index, array of re, im, csi)."""
    symbols = []
    with open(path) as handle:
        lines = handle.read().split("\n")
    row = 0
    while row < len(lines):
        fields = lines[row].split()
        row += 1
        if not fields:
            continue
        if fields[0] != "S":
            raise ValueError(f"cells line {row}: expected a symbol header")
        count = int(fields[4])
        values = np.array([lines[r].split() for r in range(row, row + count)], dtype=np.int64)
        row += count
        symbols.append((int(fields[1]), values))
    return symbols


def longest_run(symbols):
    best, start = (0, 0), 0
    for index in range(1, len(symbols) + 1):
        if index == len(symbols) or symbols[index][0] != symbols[index - 1][0] + 1:
            if index - start > best[1] - best[0]:
                best = (start, index)
            start = index
    return symbols[best[0]:best[1]]


def decode_run(config, run):
    """Depunctured pairs, erasures, the model's own decoded bits of a run,
    and per pair value whether the demapper may read it either way: its exact
    value lies within SOFT_HALF_BAND of +0.5, where the demapper's datasheet
    lets the rounded value differ from the exact rounding by one LSB."""
    serial, near = [], []
    for symbol, values in run:
        z = values[:, 0] + 1j * values[:, 1]
        soft = rx.soft_metrics(z, values[:, 2], config.constellation, unit=CELL_UNIT)
        exact = rx.soft_metrics(z, values[:, 2], config.constellation, unit=CELL_UNIT, exact=True)
        serial.append(rx.deinterleave(config, soft, symbol % SYMBOLS_PER_FRAME))
        near.append(rx.deinterleave(config, np.abs(exact - 0.5) <= SOFT_HALF_BAND,
                                    symbol % SYMBOLS_PER_FRAME))
    pairs, erasures = depuncture(np.concatenate(serial), config.rate)
    either, _ = depuncture(np.concatenate(near).astype(np.float64), config.rate)
    return pairs, erasures, either > 0, viterbi_decode(pairs, erasures, start_state=None)


def align(reference, bits):
    """Offset of the reference run inside the decoded bits, by correlation."""
    a = 2.0 * bits - 1.0
    b = 2.0 * reference[::-1] - 1.0
    score = signal.fftconvolve(a, b, mode="full")
    return int(np.argmax(score)) - (reference.size - 1)


def read_pairs(path):
    """The longest run of depunctured pairs between restarts."""
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    starts = [0] + list(np.flatnonzero(data[1:, 0]) + 1) + [data.shape[0]]
    first, last = max(zip(starts[:-1], starts[1:]), key=lambda edge: edge[1] - edge[0])
    return data[first:last, 1:3].astype(np.float64), data[first:last, 3:5].astype(bool)


def compared(pairs, erasures, own_bits, block_bits, either):
    """Comparison flags of the pairs against the block's decoded bits, placed
    by the model's decoding own_bits of the same pairs. Returns the flags,
    the either-way flags, the first pair used and the offset of pair 0 in
    block_bits."""
    inner = slice(EDGE_STEPS, own_bits.size - TAIL_STEPS)
    offset = align(own_bits[inner], block_bits) - EDGE_STEPS
    first = max(EDGE_STEPS, 6 - offset)
    last = min(own_bits.size - TAIL_STEPS, block_bits.size - offset)
    if last - first < 1000:
        raise ValueError("the decoded bits do not cover the pairs")
    differences = int(np.count_nonzero(own_bits[first:last]
                                       != block_bits[offset + first:offset + last]))
    print(f"METRIC {NAME} decoded_differences {differences} of {last - first}")
    flags, free = comparison_errors(pairs[first:last], erasures[first:last],
                                    block_bits[offset + first - 6:offset + last],
                                    either[first:last])
    return flags, free, first, offset


def comparison_errors(pairs, erasures, decoded, either):
    """One flag per compared code bit, in the re-encoder's order (X before Y,
    erased positions skipped): 1 where the hard decision of the soft value
    differs from the re-encoded decoded bits. decoded starts six bits before
    the first pair, which the encoder needs as its state."""
    x, y = tx.conv_encode(decoded)
    x, y = x[6:], y[6:]
    wrong = np.stack([x != (pairs[:, 0] > 0), y != (pairs[:, 1] > 0)], axis=1)
    return wrong[~erasures].astype(np.int64), either[~erasures].astype(np.int64)


def window_sums(values, lengths):
    values = np.asarray(values)
    cumulative = np.concatenate([np.zeros((1,) + values.shape[1:], dtype=np.int64),
                                 np.cumsum(values, axis=0)])
    edges = np.concatenate([[0], np.cumsum(lengths)])
    offsets = np.arange(max(cumulative.shape[0] - edges[-1], 0))
    return np.stack([cumulative[offsets + edges[k + 1]] - cumulative[offsets + edges[k]]
                     for k in range(len(lengths))], axis=1), offsets


def consecutive_match(flags, lengths, targets, free=None):
    """Start offsets at which consecutive runs of the given lengths hold the
    target sums, each within the count of its free values, and the offset
    with the least total excess."""
    sums, offsets = window_sums(flags, lengths)
    if offsets.size == 0:
        return [], None, None, None
    slack = np.zeros_like(sums) if free is None else window_sums(free, lengths)[0]
    excess = np.clip(np.abs(sums - np.asarray(targets)) - slack, 0, None)
    excess = excess.reshape(offsets.size, -1).sum(axis=1)
    best = int(np.argmin(excess))
    return list(offsets[excess == 0]), int(offsets[best]), sums[best], slack[best]


def main():
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    outdir = sys.argv[1]
    failures = []
    try:
        with open(os.path.join(outdir, "adc.json")) as handle:
            config = rx.config_from_sidecar(json.load(handle))
        windows = []
        window_symbols = None
        missing = None
        with open(os.path.join(outdir, "stats.txt")) as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == "window_symbols":
                    window_symbols = int(fields[1])
                elif fields and fields[0] == "window":
                    windows.append([int(v) for v in fields[1:8]])
                elif fields and fields[0] == "missing":
                    missing = int(fields[1])
        if not windows or window_symbols is None or missing is None:
            raise ValueError("statistics file incomplete")
        ber_errors, ber_bits, rs_bytes, rs_bits, uncorrectable, packets, drops = (
            np.array(column) for column in zip(*windows))

        # Compared bits, from the symbol count of the window
        x_row, y_row = PUNCTURE[config.rate]
        per_step = (sum(x_row) + sum(y_row)) / len(x_row)
        slack = int(np.ceil(TRACE_STEPS * per_step))
        nominal = window_symbols * config.coded_bits_per_symbol
        print(f"METRIC {NAME} nominal_bits {nominal} slack {slack} bits {ber_bits.tolist()}")
        for number, bits in enumerate(ber_bits, 1):
            if abs(int(bits) - nominal) > slack:
                failures.append(f"window {number} compared {bits} bits, {nominal} +- {slack} "
                                f"expected")
        if abs(int(ber_bits.sum()) - len(windows) * nominal) > slack:
            failures.append(f"{ber_bits.sum()} bits over the consecutive windows")

        # The re-encoder's own definition: the hard decisions of the pairs the
        # decoder took against its decoded bits, re-encoded. The decoded bits
        # are placed on the pairs by the model's decoding of the same pairs.
        with open(os.path.join(outdir, "decoded.txt")) as handle:
            text = handle.read().strip()
        segments = [np.frombuffer(t.encode(), dtype=np.uint8) - ord("0")
                    for t in text.split("R") if t]
        block_bits = max(segments, key=lambda b: b.size).astype(np.int64)
        pairs, erasures = read_pairs(os.path.join(outdir, "pairs.txt"))
        pair_bits = viterbi_decode(pairs, erasures, start_state=None)
        flags, _, start, pair_offset = compared(pairs, erasures, pair_bits, block_bits,
                                                np.zeros_like(erasures))
        exact, window_start, sums, _ = consecutive_match(flags, ber_bits, ber_errors)
        print(f"METRIC {NAME} pairs {pairs.shape[0]} compared {flags.size} errors "
              f"{int(flags.sum())}")
        print(f"METRIC {NAME} ber_errors block {ber_errors.tolist()} re-encoded pairs "
              f"{None if sums is None else sums.tolist()} at bit {window_start} "
              f"offsets {len(exact)}")
        if not exact:
            failures.append("no run of consecutive windows over the re-encoded pairs gives "
                            "the STAT_BER_ERRORS readouts")

        # The model's demapping of the block's equalized cells over the same
        # windows, exact but for values the demapper may round either way
        run = longest_run(read_cells(os.path.join(outdir, "cells.txt")))
        cell_pairs, cell_erasures, either, cell_bits = decode_run(config, run)
        cell_flags, free, cell_start, cell_offset = compared(cell_pairs, cell_erasures, cell_bits,
                                                             block_bits, either)
        if exact:
            # Same compared bit in both streams through the block's bit index
            pair_counts = np.concatenate([[0], np.cumsum((~erasures[start:]).sum(axis=1))])
            cell_counts = np.concatenate([[0], np.cumsum((~cell_erasures[cell_start:]).sum(axis=1))])
            pair_index = int(np.searchsorted(pair_counts, exact[0], side="right")) - 1
            remainder = exact[0] - pair_counts[pair_index]
            cell_index = pair_index + start + pair_offset - cell_offset - cell_start
            if not 0 <= cell_index < cell_counts.size:
                raise ValueError("the equalized cells do not cover the windows")
            begin = int(cell_counts[cell_index] + remainder)
            model, _ = window_sums(cell_flags[begin:], ber_bits)
            slack, _ = window_sums(free[begin:], ber_bits)
            if model.shape[0] == 0:
                raise ValueError("the equalized cells do not cover the windows")
            model, slack = model[0], slack[0]
            print(f"METRIC {NAME} ber_errors model {model.tolist()} either way "
                  f"{slack.tolist()} from {len(run)} symbols")
            if np.any(np.abs(model - ber_errors) > slack):
                failures.append("the model's errors on the equalized cells differ from "
                                "STAT_BER_ERRORS by more than the values rounded either way")

        # Packets per window, from the codeword rate
        per_packet = window_symbols * config.info_bits_per_symbol / (CODEWORD_BYTES * 8)
        for number, count in enumerate(packets, 1):
            if abs(count - per_packet) >= 2.0:
                failures.append(f"window {number} counted {count} packets, {per_packet:.2f} "
                                "expected")

        # RS counts from reedsolo on the decoded bits, every restart a new stream
        decoded = []
        for bits in segments:
            decoded += outer.decode_stream(bits, config.dispersal_seed)
        rows = np.array([(p["corrected"], p["corrected_bits"], int(p["error"])) for p in decoded],
                        dtype=np.int64).reshape(-1, 3)
        targets = np.stack([rs_bytes, rs_bits, uncorrectable], axis=1)
        exact, offset, sums, _ = consecutive_match(rows, packets, targets)
        print(f"METRIC {NAME} rs block {targets.tolist()} model "
              f"{None if sums is None else sums.tolist()} at packet {offset} "
              f"exact_offsets {len(exact)}")
        print(f"METRIC {NAME} model_packets {len(rows)} corrected_bytes {int(rows[:, 0].sum())} "
              f"uncorrectable {int(rows[:, 2].sum())}")
        if not exact:
            failures.append("no run of consecutive windows over the model's codewords gives "
                            "the RS readouts")

        # Drops against the packets missing from the stream
        print(f"METRIC {NAME} drops {drops.tolist()} missing {missing}")
        if int(drops.sum()) > missing:
            failures.append(f"{drops.sum()} drops counted, {missing} packets missing")
    except Exception as error:  # a window that cannot be checked fails
        failures.append(f"{type(error).__name__}: {error}")
    for text in failures:
        print(f"FAIL {NAME}: {text}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
