#!/usr/bin/env python3
# =============================================================================
# gen.py : differential TPS cell streams and the expected frames
# =============================================================================

import json
import pathlib
import sys

import numpy as np

SEED = 6801
SYMBOLS_PER_FRAME = 68
TPS_BITS = 67
SYNC_BITS = 16
CELL_UNIT = 4096
NOISE_RMS = 0.3   # per component, relative to a unit cell
PHASE_DRIFT = 0.04  # common phase step per symbol, radians

# Segments: mode, carriers, frames, sync word, confirm, miss, frame number
# position, first frame number, frames sent with a foreign sync word at the
# end, how the segment starts, and the disagreeing symbols in a row that raise
# phase_mismatch. A flush or reset comes in the middle of the previous
# segment's last symbol, and the first cell after a reset comes in the first
# clock out of it.
START_FLUSH = 1
START_RESET = 2
SEGMENTS = [
    {"mode": 0, "carriers": 17, "frames": 9, "word": 0x35EE, "confirm": 2, "miss": 2,
     "position": 23, "first_number": 2, "foreign": 3, "start": 0, "phase_run": 4},
    {"mode": 1, "carriers": 68, "frames": 7, "word": 0xA1C6, "confirm": 3, "miss": 3,
     "position": 40, "first_number": 1, "foreign": 0, "start": START_FLUSH, "phase_run": 2},
    {"mode": 0, "carriers": 17, "frames": 4, "word": 0x5C3A, "confirm": 1, "miss": 1,
     "position": 60, "first_number": 0, "foreign": 0, "start": START_RESET, "phase_run": 1},
]

# Short stretches of a wrong pilot phase in one frame of every segment, as
# (first index, length), around every run limit of the segments
SHORT_RUN_FRAME = 5
SHORT_RUNS = ((2, 1), (8, 2), (15, 3), (23, 4), (32, 5), (44, 7))


def frame_bits(rng, number, word, position, foreign):
    # s1 to s67 as a list, s1 first. s1 is the sync word's MSB.
    bits = [int(b) for b in rng.integers(0, 2, TPS_BITS)]
    if foreign:
        sync = int(rng.integers(1, 1 << SYNC_BITS))
        while sync in (word, word ^ 0xFFFF):
            sync = int(rng.integers(1, 1 << SYNC_BITS))
    else:
        sync = word if number % 2 == 0 else word ^ 0xFFFF
    for i in range(SYNC_BITS):
        bits[i] = (sync >> (SYNC_BITS - 1 - i)) & 1
    bits[position - 1] = (number >> 1) & 1
    bits[position] = number & 1
    return bits


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    headers = []
    cells = []
    expected = []
    symbol_number = 0
    seq = int(rng.integers(0, 256))
    for number_of_segment, segment in enumerate(SEGMENTS):
        carriers = segment["carriers"]
        frames = segment["frames"] + segment["foreign"]
        reference = rng.integers(0, 2, carriers)
        gain = rng.uniform(0.4, 1.5, carriers) * np.exp(2j * np.pi * rng.random(carriers))
        start_symbol = int(rng.integers(20, 60))
        total = frames * SYMBOLS_PER_FRAME

        # Transmitted bits and the differential chain per carrier
        frame_list = []
        for frame in range(frames):
            number = (segment["first_number"] + frame) % 4
            foreign = frame >= segment["frames"]
            frame_list.append({"number": number, "foreign": foreign,
                               "bits": frame_bits(rng, number, segment["word"],
                                                  segment["position"], foreign)})

        # Symbols dropped on the way (a lost one, the next carries seq_break),
        # one symbol cut short, and a stretch with the wrong pilot phase
        lost = {4 * SYMBOLS_PER_FRAME + 30} if frames > 4 else {2 * SYMBOLS_PER_FRAME + 5}
        short = {6 * SYMBOLS_PER_FRAME + 50} if segment["mode"] == 0 and frames > 6 else set()
        wrong_phase = set(range(7 * SYMBOLS_PER_FRAME, 7 * SYMBOLS_PER_FRAME + 34))
        short_frame = SHORT_RUN_FRAME if frames > SHORT_RUN_FRAME else frames - 1
        for offset, length in SHORT_RUNS:
            first_wrong = short_frame * SYMBOLS_PER_FRAME + offset
            wrong_phase |= set(range(first_wrong, first_wrong + length))
        phase_unknown = set(range(start_symbol, start_symbol + 12))

        value = np.zeros(carriers)
        phase = 0.0
        segment_symbols = []
        pending_break = False
        first = True
        for symbol in range(total):
            frame, index = divmod(symbol, SYMBOLS_PER_FRAME)
            if index == 0:
                value = 1.0 - 2.0 * reference
            else:
                value = value * (1 - 2 * frame_list[frame]["bits"][index - 1])
            phase += PHASE_DRIFT
            seq_now = seq
            seq = (seq + 1) % 256
            if symbol < start_symbol:
                continue
            if symbol in lost:
                pending_break = True
                continue
            noise = (rng.normal(0, NOISE_RMS, carriers) + 1j * rng.normal(0, NOISE_RMS, carriers))
            received = (gain * value * np.exp(1j * phase) + noise) * CELL_UNIT
            re = np.clip(np.round(received.real), -32768, 32767).astype(int)
            im = np.clip(np.round(received.imag), -32768, 32767).astype(int)
            count = carriers - 1 if symbol in short else carriers
            cut = symbol == total - 1 and number_of_segment + 1 < len(SEGMENTS)
            if cut:
                count = carriers // 2
            pilot_ok = symbol not in phase_unknown
            pilot_phase = (index + (1 if symbol in wrong_phase else 0)) % 4
            headers.append(f"{segment['mode']} {seq_now:x} {int(pending_break)} {pilot_phase} "
                           f"{int(pilot_ok)} {count} {segment['start'] if first else 0} "
                           f"{int(not cut)} {segment['word']:x} {segment['confirm']:x} "
                           f"{segment['miss']:x} {segment['position']:x} "
                           f"{segment['phase_run']}\n")
            for k in range(count):
                cells.append(f"{(re[k] & 0xFFFF):04x}{(im[k] & 0xFFFF):04x}\n")
            segment_symbols.append({"number": symbol_number, "frame": frame, "index": index,
                                    "seq": seq_now, "seq_break": pending_break,
                                    "whole": count == carriers, "closes": not cut,
                                    "pilot_ok": pilot_ok,
                                    "pilot_phase": pilot_phase})
            symbol_number += 1
            pending_break = False
            first = False
        expected.append({
            "mode": segment["mode"], "confirm": segment["confirm"], "miss": segment["miss"],
            "phase_run": segment["phase_run"],
            "word": segment["word"], "position": segment["position"],
            "frames": [{"number": f["number"], "foreign": f["foreign"],
                        "bits": "".join(str(b) for b in f["bits"])} for f in frame_list],
            "symbols": segment_symbols,
        })
        seq = (seq + int(rng.integers(5, 40))) % 256
        print(f"segment {number_of_segment}: {len(segment_symbols)} symbols, "
              f"{frames} frames, carriers {carriers}")

    (outdir / "symbols.txt").write_text("".join(headers))
    (outdir / "cells.hex").write_text("".join(cells))
    (outdir / "counts.txt").write_text(f"{len(headers)} {len(cells)}\n")
    (outdir / "expected.json").write_text(json.dumps(expected))


if __name__ == "__main__":
    main()
