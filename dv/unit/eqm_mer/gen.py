#!/usr/bin/env python3
# =============================================================================
# gen.py : measurement stimulus, random cells through a channel with AWGN
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402

NORM = {"qpsk": 2.0, "16qam": 10.0, "64qam": 42.0}
LEVELS = {"qpsk": 2, "16qam": 4, "64qam": 8}
CONST_CODE = {"qpsk": 0, "16qam": 1, "64qam": 2}
ESTIMATE_MARGIN_DB = 12.0    # estimate noise below the cell noise
SEQ_START = 240
CORRECTIONS = (0, 0, 0)      # QPSK, 16-QAM, 64-QAM, 1/256 dB, datasheet section 6.4
OTHER_CORRECTIONS = (17, -23, -48)
AVG_LOG2 = 1
IR_TAPS = 1024
FRAME_FROM = 10              # frame reference valid from this symbol on
FRAME_IDX = 66               # index of symbol FRAME_FROM - 1
# Estimate noise correction of sets 0 to 3 (db in 1/256 dB, scale in 2^-15).
# Set 0 carries the stimulus' own estimate noise, g = 10^(-1.2), by the rule
# of the datasheet, section 6.8. The others only test the set selection.
ESTIMATE_GAIN = 10 ** (-ESTIMATE_MARGIN_DB / 10)
NOISE_DB = (round(2560 * np.log10(1 + ESTIMATE_GAIN)), -50, 200, 1000)
NOISE_SCALE = (round(2 ** 15 / (1 + ESTIMATE_GAIN)), 0x9000, 0x6000, 0x4000)
# Paths of each channel as (gain, delay in samples)
PATHS = {"flat": [(0.9 * np.exp(0.7j), 0.0)],
         "mild": [(0.9, 0.0), (0.3 * np.exp(0.7j), 3.0)],
         "echo": [(0.8, 0.0), (0.55 * np.exp(2.1j), 70.0), (0.2 * np.exp(-1.0j), 150.0)]}


def symbol_plan():
    """One dict per symbol, commands applied before it, reads after it."""
    plan = [dict(mode="2k", const="qpsk", cn=30.0, valid=0)]
    for const in ("qpsk", "16qam", "64qam"):
        for cn in (20.0, 25.0, 30.0, 40.0):
            plan += [dict(mode="2k", const=const, cn=cn, valid=1) for _ in range(2)]
    # low MER across the bias table, and below its first bin
    for const, cn in (("qpsk", 3.0), ("qpsk", 8.0), ("16qam", 12.0), ("64qam", 10.0), ("64qam", 16.0)):
        plan += [dict(mode="2k", const=const, cn=cn, valid=1) for _ in range(2)]
    # decision bias off, raw MER plus the correction registers
    plan += [dict(mode="2k", const="64qam", cn=20.0, valid=1, decision=0, corrections=OTHER_CORRECTIONS)
             for _ in range(2)]
    plan += [dict(mode="2k", const="16qam", cn=14.0, valid=1, corrections=OTHER_CORRECTIONS)
             for _ in range(2)]
    # a frequency-selective channel, reported beside the AWGN target
    plan += [dict(mode="2k", const="64qam", cn=20.0, valid=1, channel="mild") for _ in range(2)]
    # per-carrier L = 2 over four symbols with capture of equalized cells
    for index in range(4):
        plan.append(dict(mode="2k", const="16qam", cn=30.0, valid=1, channel="echo"))
    plan[-4].update(arm=2, capture=(0, 3, 5), fill_reads=8)
    # ignored: the buffer is still being filled
    plan[-3].update(read_busy=1, capture=(1, 1, 0), ignored=1)
    plan[-1].update(read_carrier=1, read_capture=1)
    # per-carrier L = 0 with capture of channel estimates
    plan.append(dict(mode="2k", const="64qam", cn=35.0, valid=1, channel="echo", arm=0,
                     capture=(1, 1, 2), read_carrier=1, read_capture=1, corrections=(0, 0, 37)))
    # per-carrier L = 1, capture of impulse-response taps
    plan.append(dict(mode="2k", const="qpsk", cn=25.0, valid=1, channel="echo", arm=1))
    plan.append(dict(mode="2k", const="qpsk", cn=25.0, valid=1, channel="echo", ir=1,
                     capture=(2, 2, 10), read_carrier=1, read_capture=1, corrections=(-29, 0, 0),
                     decision=0))
    # restarts: a symbol without a valid estimate, a sequence break, a flush
    restart = [dict(mode="2k", const="16qam", cn=30.0, valid=1, channel="echo") for _ in range(6)]
    restart[0].update(arm=2)
    restart[1].update(valid=0)
    restart[-1].update(read_carrier=1)
    plan += restart
    plan += [dict(mode="2k", const="qpsk", cn=30.0, valid=1, channel="echo", arm=1),
             dict(mode="2k", const="qpsk", cn=30.0, valid=1, channel="echo", seq_break=1),
             dict(mode="2k", const="qpsk", cn=30.0, valid=1, channel="echo", read_carrier=1),
             dict(mode="2k", const="qpsk", cn=30.0, valid=1, channel="echo", arm=1),
             dict(mode="2k", const="qpsk", cn=30.0, valid=1, channel="echo", flush=1, read_carrier=1)]
    plan.append(dict(mode="8k", const="64qam", cn=30.0, valid=1))
    plan.append(dict(mode="8k", const="64qam", cn=30.0, valid=1))
    # other sets on a few symbols: a whole averaging window, a window that
    # changes set, and the first symbol of the L = 1 measurement
    plan[9].update(est_set=2)
    plan[10].update(est_set=2)
    plan[11].update(est_set=1)
    plan[12].update(est_set=3)
    plan[33].update(est_set=1)
    plan[36].update(est_set=3)
    plan[41].update(est_set=1)
    plan[42].update(est_set=3)
    plan[46].update(est_set=2)
    return plan


def cells_of(rng, const, count):
    side = LEVELS[const]
    levels = np.arange(-(side - 1), side, 2)
    return (rng.choice(levels, count) + 1j * rng.choice(levels, count)) / np.sqrt(NORM[const])


def main(plan_of=None):
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(47)
    plan = (plan_of or symbol_plan)()
    lists = {mode: model.load_lists(mode) for mode in ("2k", "8k")}
    paths = PATHS

    words = []
    records = []
    with open(os.path.join(outdir, "symbols.txt"), "w") as handle:
        for index, entry in enumerate(plan):
            mode = entry["mode"]
            count = model.K[mode]
            cp, tps, _ = lists[mode]
            types = model.cell_types(mode, index % 4, cp, tps)
            response = model.channel(mode, paths[entry.get("channel", "flat")])
            sent = cells_of(rng, entry["const"], count)
            boost = np.where(types == model.CELL_DATA, 1.0, 4.0 / 3.0)
            sent = np.where(types == model.CELL_DATA, sent, boost * rng.choice([-1.0, 1.0], count))
            noise_power = np.mean(np.abs(response) ** 2) * 10 ** (-entry["cn"] / 10)
            noise = np.sqrt(noise_power / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
            estimate_power = noise_power * 10 ** (-ESTIMATE_MARGIN_DB / 10)
            estimate_noise = np.sqrt(estimate_power / 2) * (rng.standard_normal(count)
                                                            + 1j * rng.standard_normal(count))
            received = (response * sent + noise) * model.CELL_UNIT
            estimate = (response + estimate_noise) * model.CELL_UNIT
            y = np.clip(np.round(received.real), -32768, 32767) + 1j * np.clip(np.round(received.imag), -32768, 32767)
            h = np.clip(np.round(estimate.real), -32768, 32767) + 1j * np.clip(np.round(estimate.imag), -32768, 32767)
            seq = (SEQ_START + index) % 256
            frame = index >= FRAME_FROM
            arm = entry.get("arm", -1)
            capture = entry.get("capture", (-1, 1, 0))
            fields = [1 if mode == "8k" else 0, count, seq, entry["valid"], CONST_CODE[entry["const"]],
                      int(frame), (SEQ_START + FRAME_FROM - 1) % 256, FRAME_IDX,
                      int(arm >= 0), max(arm, 0), capture[0], capture[1], capture[2],
                      entry.get("read_busy", 0), entry.get("read_carrier", 0),
                      entry.get("read_capture", 0), IR_TAPS if entry.get("ir") else 0,
                      entry.get("seq_break", 0), entry.get("flush", 0), entry.get("decision", 1),
                      *entry.setdefault("corrections", CORRECTIONS), entry.get("fill_reads", 0),
                      entry.setdefault("est_set", 0)]
            entry.setdefault("decision", 1)
            handle.write(" ".join(str(value) for value in fields) + "\n")
            for carrier in range(count):
                word = int(types[carrier])
                for value in (y[carrier].real, y[carrier].imag, h[carrier].real, h[carrier].imag):
                    word = (word << 16) | (int(value) & 0xFFFF)
                words.append(word)
            records.append(dict(entry, types=types, y=y, h=h, sent=sent, seq=seq, index=index,
                                response=response))

    taps = rng.integers(-32768, 32768, (IR_TAPS, 2))
    with open(os.path.join(outdir, "ir.hex"), "w") as handle:
        for re_part, im_part in taps:
            handle.write(f"{(int(re_part) & 0xFFFF) << 16 | (int(im_part) & 0xFFFF):08x}\n")
    with open(os.path.join(outdir, "beats.hex"), "w") as handle:
        for word in words:
            handle.write(f"{word:018x}\n")
    with open(os.path.join(outdir, "config.txt"), "w") as handle:
        handle.write(f"{AVG_LOG2}\n")
        for db, scale in zip(NOISE_DB, NOISE_SCALE):
            handle.write(f"{db} {scale}\n")
    np.save(os.path.join(outdir, "expected.npy"),
            np.array([dict(records=records, taps=taps, recommended=CORRECTIONS, avg_log2=AVG_LOG2,
                           noise_db=NOISE_DB, noise_scale=NOISE_SCALE,
                           frame_from=FRAME_FROM, frame_idx=FRAME_IDX)], dtype=object),
            allow_pickle=True)


if __name__ == "__main__":
    main()
