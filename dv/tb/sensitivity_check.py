#!/usr/bin/env python3
# =============================================================================
# sensitivity_check.py : BER crossings of the block and the reference model
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import numpy as np  # noqa: E402

from model import rx, tx  # noqa: E402

TARGET_BER = 2e-4
LIMIT_DB = 0.3

# A point with no error is placed at half an error, so the crossing stays finite
EMPTY_ERRORS = 0.5


def read_points(outdir):
    # Lines of sensitivity.txt: point C/N first last bits errors MER symbols
    points = []
    width = None
    with open(os.path.join(outdir, "sensitivity.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "info_bits_per_symbol":
                width = int(fields[1])
            elif fields[0] == "point" and len(fields) == 8:
                points.append({"cn": float(fields[1]), "first": int(fields[2]),
                               "last": int(fields[3]), "bits": int(fields[4]),
                               "errors": int(fields[5]), "mer": float(fields[6]),
                               "outdir": outdir})
            else:
                raise ValueError(f"unparsed line in sensitivity.txt: {line.strip()!r}")
    if width is None:
        raise ValueError("sensitivity.txt gives no info_bits_per_symbol")
    return points, width


def model_counts(outdir, points, width, key="model", exact=False):
    # The reference receiver's bit errors and MER on the symbols of each point
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    if config.info_bits_per_symbol != width:
        raise ValueError(f"capture has {config.info_bits_per_symbol} info bits a symbol, "
                         f"the test {width}")
    receiver = rx.make_receiver(sidecar)
    receiver.exact_metrics = exact
    result = receiver.run(samples, sidecar.get("lead_samples", 0) or 0,
                          sidecar.get("first_symbol", 0) or 0)
    decoded = result["decoded_bits"]
    frame_index = np.asarray(result["frame_index"])
    offset = int(frame_index[0]) * width
    sent = tx.build_cells(config, int(frame_index[-1]) + 1)["bits"]

    # The decoder's last 128 bits have no traceback behind them
    usable = offset + decoded.size - 128
    for point in points:
        low, high = point["first"] * width, (point["last"] + 1) * width
        if low < offset or high > usable:
            raise ValueError(f"model decoded bits {offset} to {usable}, point at "
                             f"{point['cn']:.2f} dB needs {low} to {high}")
        wrong = decoded[low - offset:high - offset] != sent[low:high]
        point[key + "_bits"] = high - low
        point[key + "_errors"] = int(np.count_nonzero(wrong))
        rows = np.flatnonzero((frame_index >= point["first"]) & (frame_index <= point["last"]))
        sums = result["mer_sums"][rows]
        point[key + "_mer"] = 10 * np.log10(sums[:, 0].sum() / sums[:, 1].sum())


def crossing(cn, errors, bits):
    # C/N where log10(BER), interpolated linearly between the two points
    # that bracket it, meets the target. None where no pair brackets it.
    order = np.argsort(cn)
    cn = np.asarray(cn, dtype=float)[order]
    ber = np.maximum(np.asarray(errors, dtype=float)[order], EMPTY_ERRORS)
    ber = ber / np.asarray(bits, dtype=float)[order]
    above = np.flatnonzero(ber >= TARGET_BER)
    if above.size == 0 or above[-1] == cn.size - 1:
        return None
    low = above[-1]
    slope = (np.log10(ber[low + 1]) - np.log10(ber[low])) / (cn[low + 1] - cn[low])
    return cn[low] + (np.log10(TARGET_BER) - np.log10(ber[low])) / slope


def check(name, expected, outdirs):
    """Joins the points of every folder and compares the two crossings."""
    points = []
    for outdir in outdirs:
        found, width = read_points(outdir)
        model_counts(outdir, found, width)
        model_counts(outdir, found, width, "exact", exact=True)
        points += found

    failures = []
    recorded = sorted(point["cn"] for point in points)
    if recorded != sorted(expected):
        failures.append(f"points at {recorded} dB, expected {sorted(expected)} dB")

    for point in sorted(points, key=lambda item: item["cn"]):
        print(f"METRIC {name} sensitivity cn {point['cn']:.2f} "
              f"symbols {point['first']}-{point['last']} "
              f"block {point['errors']}/{point['bits']} ({point['errors'] / point['bits']:.3e}) "
              f"model {point['model_errors']}/{point['model_bits']} "
              f"({point['model_errors'] / point['model_bits']:.3e}) "
              f"mer block {point['mer']:.2f} model {point['model_mer']:.2f} dB")
        if point["bits"] != point["model_bits"]:
            failures.append(f"block checked {point['bits']} bits at {point['cn']:.2f} dB, "
                            f"the symbols hold {point['model_bits']}")

    cn = [point["cn"] for point in points]
    block = crossing(cn, [point["errors"] for point in points], [point["bits"] for point in points])
    model = crossing(cn, [point["model_errors"] for point in points],
                     [point["model_bits"] for point in points])
    print(f"METRIC {name} crossing block {block if block is None else round(block, 3)} "
          f"model {model if model is None else round(model, 3)} dB")
    if block is None or model is None:
        failures.append("the points do not bracket the BER of 2e-4 for "
                        + ("the block" if block is None else "the model"))
    elif abs(block - model) > LIMIT_DB:
        failures.append(f"block reaches 2e-4 at {block:.2f} dB C/N, the model at {model:.2f} dB, "
                        f"{block - model:+.2f} dB apart (limit {LIMIT_DB} dB)")
    else:
        print(f"METRIC {name} crossing difference {block - model:+.3f} dB")

    # Reported only, the model with soft metrics before rounding and saturation
    exact = crossing(cn, [point["exact_errors"] for point in points],
                     [point["exact_bits"] for point in points])
    print(f"METRIC {name} crossing model_unrounded {exact if exact is None else round(exact, 3)} "
          f"dB, errors " + " ".join(f"{point['cn']:.2f}:{point['exact_errors']}"
                                    for point in sorted(points, key=lambda item: item["cn"])))

    for text in failures:
        print(f"FAIL {name}: {text}")
    return 1 if failures else 0


def main(name, expected):
    if len(sys.argv) < 2:
        print("usage: check.py OUTDIR [OUTDIR ...]")
        return 2
    try:
        return check(name, expected, sys.argv[1:])
    except Exception as error:  # a capture or point file that cannot be read fails
        print(f"FAIL {name}: {type(error).__name__}: {error}")
        return 1
