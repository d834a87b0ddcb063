#!/usr/bin/env python3
# =============================================================================
# capture_check.py : reference receiver on a top-level test capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import numpy as np  # noqa: E402

from model import rx, tx  # noqa: E402


def read_packets(path):
    packets = []
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if text:
                packets.append(np.frombuffer(bytes.fromhex(text), dtype=np.uint8))
    return packets


def check_tps(result, config, name, minimum):
    # Every whole frame that the model decodes must equal the frame sent
    frames = rx.tps_frames(result, config)
    failures = []
    wrong = 0
    for frame in frames:
        index = int(result["frame_index"][frame["row"]]) // 68
        wrong += int(np.count_nonzero(frame["bits"][1:] != tx.tps_bits(config, index)[1:]))
    print(f"METRIC {name} model_tps_frames {len(frames)} wrong_bits {wrong}")
    if len(frames) < minimum:
        failures.append(f"model decoded {len(frames)} TPS frames, expected at least {minimum}")
    if wrong:
        failures.append(f"model TPS frames hold {wrong} wrong bits")
    return failures


def check_mer_points(outdir, result, name, correction_db, limit_db=0.3):
    # Each MER_AVERAGE readout against the model's MER over the same symbols,
    # with the estimate noise correction of the model's own set added
    frame_index = np.asarray(result["frame_index"])
    sums = result["mer_sums"]
    valid = np.asarray(result["valid"])
    failures = []
    points = 0
    with open(os.path.join(outdir, "mer_points.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] != "point":
                continue
            label, cn_db, readout = fields[1], float(fields[2]), float(fields[3])
            first, last = int(fields[4]), int(fields[5])
            rows = np.flatnonzero((frame_index >= first) & (frame_index <= last))
            points += 1
            if rows.size != last - first + 1 or not valid[rows].all():
                failures.append(f"model has no valid MER for symbols {first} to {last}")
                continue
            model_db = 10 * np.log10(sums[rows, 0].sum() / sums[rows, 1].sum()) + correction_db
            error = readout - model_db
            print(f"METRIC {name} mer_model {label} cn {cn_db:.1f} readout {readout:.2f} "
                  f"model {model_db:.2f} error {error:+.2f} symbols {first}-{last}")
            if abs(error) > limit_db:
                failures.append(f"MER readout {readout:.2f} dB against the model's "
                                f"{model_db:.2f} dB at {cn_db:.1f} dB C/N")
    if not points:
        failures.append("no MER point recorded")
    return failures


def check(outdir, name, minimum, mer_floor=None, tps_frames=0, mer_points=False):
    """Decodes OUTDIR/adc.bin and requires every packet correct and in order."""
    sent = read_packets(os.path.join(outdir, "packets.hex"))
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    receiver = rx.make_receiver(sidecar)
    result = receiver.run(samples, sidecar.get("lead_samples", 0) or 0,
                          sidecar.get("first_symbol", 0) or 0)
    packets = result["packets"]
    sequences = [int.from_bytes(bytes(p["data"][1:5]), "big") for p in packets]
    flagged = sum(1 for p in packets if p["error"])
    wrong = sum(1 for p, s in zip(packets, sequences)
                if not p["error"] and (s >= len(sent) or not np.array_equal(p["data"], sent[s])))
    print(f"METRIC {name} model_packets {len(packets)} flagged {flagged} wrong {wrong} "
          f"mer {result['mer_db']:.2f} dB")
    failures = []
    if len(packets) < minimum:
        failures.append(f"model decoded {len(packets)} packets, expected at least {minimum}")
    if flagged or wrong:
        failures.append(f"model found {flagged} flagged and {wrong} wrong packets")
    if sequences and sequences != list(range(sequences[0], sequences[0] + len(sequences))):
        failures.append("model packets out of order or missing")
    if mer_floor is not None and not result["mer_db"] >= mer_floor:
        failures.append(f"model MER {result['mer_db']:.2f} dB below {mer_floor} dB")
    if tps_frames:
        failures += check_tps(result, config, name, tps_frames)
    if mer_points:
        correction = rx.corrected_readouts(result, receiver)
        print(f"METRIC {name} model_set {correction['set']} correction {correction['db']:.3f} dB")
        failures += check_mer_points(outdir, result, name, correction["db"])
    for text in failures:
        print(f"FAIL {name}: {text}")
    return 1 if failures else 0


def main(name, minimum, mer_floor=None, tps_frames=0, mer_points=False):
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    try:
        return check(sys.argv[1], name, minimum, mer_floor, tps_frames, mer_points)
    except Exception as error:  # a capture that cannot be decoded fails
        print(f"FAIL {name}: {type(error).__name__}: {error}")
        return 1
