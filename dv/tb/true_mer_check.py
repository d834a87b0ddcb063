#!/usr/bin/env python3
# =============================================================================
# true_mer_check.py : MER readouts against the true MER of the capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import capture_check  # noqa: E402
from model import rx  # noqa: E402
from model.common import CELL_UNIT  # noqa: E402

LIMIT_DB = 0.3
FLOOR_CN_DB = 40.0
NOT_MEASURED = 1 << 31


# -----------------------------------------------------------------------------
# Points file
# -----------------------------------------------------------------------------
def read_points(path):
    averages, carriers = [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "average":
                averages.append({"label": fields[1], "cn": float(fields[2]),
                                 "readout": float(fields[3]), "first": int(fields[4]),
                                 "last": int(fields[5]), "noise_var": int(fields[6]),
                                 "channel_power": float(fields[7]), "monitor": float(fields[8])})
            elif fields[0] == "carrier":
                carriers.append({"label": fields[1], "cn": float(fields[2]),
                                 "first": int(fields[3]), "last": int(fields[4]),
                                 "words": np.zeros(int(fields[5]), dtype=np.int64),
                                 "read": np.zeros(int(fields[5]), dtype=bool)})
            elif fields[0] == "word":
                carrier = int(fields[1])
                carriers[-1]["words"][carrier] = int(fields[2], 16)
                carriers[-1]["read"][carrier] = True
            else:
                raise ValueError(f"unknown line in the points file: {line.strip()}")
    return averages, carriers


def symbol_rows(result, first, last):
    # Rows of the model's run holding transmitted symbols first to last, all valid
    index = np.asarray(result["frame_index"])
    rows = np.flatnonzero((index >= first) & (index <= last))
    if rows.size != last - first + 1 or not np.asarray(result["valid"])[rows].all():
        return None
    return rows


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_average(name, point, result, true, correction, failures):
    rows = symbol_rows(result, point["first"], point["last"])
    if rows is None:
        failures.append(f"model has no valid symbols {point['first']} to {point['last']}")
        return
    true_db = rx.mer_db(true["sums"][rows])
    model_db = rx.mer_db(result["mer_sums"][rows])
    corrected_db = model_db + correction["db"]
    difference = point["readout"] - true_db

    # NOISE_VAR in units of Y^2 against the channel power it is read at
    noise_db = 10 * np.log10(point["noise_var"] / (point["channel_power"] * CELL_UNIT ** 2))
    true_noise_db = 10 * np.log10(np.mean(true["noise"][rows, 0]) / np.mean(true["noise"][rows, 1]))
    noise_difference = noise_db - true_noise_db
    print(f"METRIC {name} true_mer {point['label']} cn {point['cn']:.1f} "
          f"readout {point['readout']:.2f} true {true_db:.2f} difference {difference:+.2f} "
          f"model {model_db:.2f} model_corrected {corrected_db:.2f} "
          f"model_corrected_minus_true {corrected_db - true_db:+.2f} "
          f"symbols {point['first']}-{point['last']}")
    constellation = point["label"]
    readout_db = rx.readout_mer_db(result, rows, constellation) + correction["db"]
    readout_noise_db = 10 * np.log10(rx.readout_noise(result, rows, constellation) * correction["scale"]
                                     / np.mean(true["noise"][rows, 1]))
    print(f"METRIC {name} model_readout {point['label']} cn {point['cn']:.1f} "
          f"mer {readout_db:.2f} minus_true {readout_db - true_db:+.2f} "
          f"noise_var {readout_noise_db:.2f} minus_true {readout_noise_db - true_noise_db:+.2f}")
    print(f"METRIC {name} noise_var {point['label']} cn {point['cn']:.1f} "
          f"readout {noise_db:.2f} true {true_noise_db:.2f} difference {noise_difference:+.2f} "
          f"dB below the channel power")
    # The block's own noise floor shows most at the highest C/N
    if point["cn"] >= FLOOR_CN_DB:
        block = 10 ** (-point["readout"] / 10) - 10 ** (-true_db / 10)
        floor_text = f"{-10 * np.log10(block):.2f}" if block > 0 else "none"
        print(f"METRIC {name} block_floor {point['label']} cn {point['cn']:.1f} "
              f"difference {difference:+.2f} limit {LIMIT_DB:.1f} implied_floor_db {floor_text}")
    if abs(difference) > LIMIT_DB:
        failures.append(f"MER readout {point['readout']:.2f} dB against the true "
                        f"{true_db:.2f} dB at {point['cn']:.1f} dB C/N")
    if abs(noise_difference) > LIMIT_DB:
        failures.append(f"NOISE_VAR {noise_db:.2f} dB against the channel's {true_noise_db:.2f} dB "
                        f"at {point['cn']:.1f} dB C/N")


def check_carriers(name, point, result, true, correction, failures):
    rows = symbol_rows(result, point["first"], point["last"])
    if rows is None:
        failures.append(f"model has no valid symbols {point['first']} to {point['last']}")
        return
    if not point["read"].all():
        failures.append(f"per-carrier window read on {int(point['read'].sum())} carriers only")
        return
    true_db = rx.carrier_mer_db(true["cell_error"][rows])
    model_db = rx.carrier_mer_db(true["readout_cell_error"][rows]) + correction["db"]
    words = point["words"]
    measured = (words & NOT_MEASURED) == 0
    values = words & 0xFFFF
    readout = np.where(values >= 0x8000, values - 0x10000, values) / 256.0
    expected = ~np.isnan(true_db)
    wrong_flags = np.flatnonzero(measured != expected)
    if wrong_flags.size:
        failures.append(f"{wrong_flags.size} carriers flagged against their data cells, "
                        f"first {int(wrong_flags[0])}")
    both = measured & expected
    difference = np.where(both, readout - np.where(expected, true_db, 0.0), np.nan)
    model_difference = np.where(both, model_db - np.where(expected, true_db, 0.0), np.nan)
    scattered = both & (np.arange(words.size) % 3 == 0)
    others = both & ~scattered
    means = {"all": np.nanmean(difference), "scattered": np.nanmean(difference[scattered]),
             "other": np.nanmean(difference[others])}
    comb_readout = np.mean(readout[scattered]) - np.mean(readout[others])
    comb_true = np.mean(true_db[scattered]) - np.mean(true_db[others])
    print(f"METRIC {name} carrier_mer {point['label']} cn {point['cn']:.1f} "
          f"readout {np.mean(readout[both]):.2f} true {np.mean(true_db[both]):.2f} "
          f"mean_difference {means['all']:+.2f} scattered {means['scattered']:+.2f} "
          f"other {means['other']:+.2f} symbols {point['first']}-{point['last']}")
    print(f"METRIC {name} carrier_comb {point['label']} cn {point['cn']:.1f} "
          f"readout {comb_readout:+.2f} true {comb_true:+.2f}")

    # Spread of single carriers, for the block and for the model's corrected
    # readout on the same symbols. Over 256 symbols the product of the cell
    # noise and the estimate noise alone spreads a carrier by about 0.15 dB
    # rms, so single carriers are reported against the model, not failed.
    for source, values in (("block", difference), ("model", model_difference)):
        worst = int(np.nanargmax(np.abs(values)))
        print(f"METRIC {name} carrier_spread {source} cn {point['cn']:.1f} "
              f"rms {np.sqrt(np.nanmean(values ** 2)):.2f} worst {values[worst]:+.2f} at {worst} "
              f"over_limit {int(np.count_nonzero(np.abs(values[both]) > LIMIT_DB))} "
              f"of {int(both.sum())}")
    for group, value in means.items():
        if abs(value) > LIMIT_DB:
            failures.append(f"per-carrier MER of the {group} carriers {value:+.2f} dB from the true "
                            f"MER on average at {point['cn']:.1f} dB C/N")
    if abs(comb_readout - comb_true) > LIMIT_DB:
        failures.append(f"scattered-pilot carriers read {comb_readout:+.2f} dB from the others, "
                        f"true {comb_true:+.2f} dB")


def check(outdir, name, minimum):
    averages, carriers = read_points(os.path.join(outdir, "true_mer_points.txt"))
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    receiver = rx.make_receiver(sidecar)
    result = receiver.run(samples, sidecar.get("lead_samples", 0) or 0,
                          sidecar.get("first_symbol", 0) or 0)
    true = rx.true_mer(result, config, sidecar.get("echoes", []))
    correction = rx.corrected_readouts(result, receiver)

    # The stimulus itself must decode cleanly
    sent = capture_check.read_packets(os.path.join(outdir, "packets.hex"))
    packets = result["packets"]
    sequences = [int.from_bytes(bytes(p["data"][1:5]), "big") for p in packets]
    bad = sum(1 for p, s in zip(packets, sequences)
              if p["error"] or s >= len(sent) or not np.array_equal(p["data"], sent[s]))
    print(f"METRIC {name} model_packets {len(packets)} bad {bad} extent {result['extent']} "
          f"set {correction['set']} noise_gain {correction['gain']:.4f} "
          f"correction {correction['db']:.3f} dB")

    failures = []
    if len(packets) < minimum or bad:
        failures.append(f"model decoded {len(packets)} packets, {bad} flagged or wrong")
    if not averages and not carriers:
        failures.append("no point recorded")
    for point in averages:
        check_average(name, point, result, true, correction, failures)
    for point in carriers:
        check_carriers(name, point, result, true, correction, failures)
    for text in failures:
        print(f"FAIL {name}: {text}")
    return 1 if failures else 0


def main(name, minimum):
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    try:
        return check(sys.argv[1], name, minimum)
    except Exception as error:  # a capture or points file that cannot be read fails
        print(f"FAIL {name}: {type(error).__name__}: {error}")
        return 1
