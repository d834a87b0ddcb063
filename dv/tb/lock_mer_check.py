#!/usr/bin/env python3
# =============================================================================
# lock_mer_check.py : equalized cells after lock against the transmitted cells
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import capture_check  # noqa: E402
from model import rx, tx  # noqa: E402
from model.common import CELL_UNIT  # noqa: E402


# -----------------------------------------------------------------------------
# Cells file
# -----------------------------------------------------------------------------
def read_cells(path):
    """Symbols of cells.txt in order, each (transmitted symbol, cells)."""
    symbols = []
    values = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "S":
                values = []
                symbols.append((int(fields[1]), int(fields[4]), values))
            elif values is not None and len(fields) == 3:
                values.append(complex(int(fields[0]), int(fields[1])) / CELL_UNIT)
            else:
                raise ValueError(f"unknown line in the cells file: {line.strip()}")
    for symbol, count, cells in symbols:
        if len(cells) != count:
            raise ValueError(f"symbol {symbol} holds {len(cells)} cells of {count}")
    return [(symbol, np.array(cells)) for symbol, _, cells in symbols]


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def weighted_mer_db(cells, sent, weight):
    error = np.sum(weight * np.abs(cells - sent) ** 2)
    return 10 * np.log10(np.sum(weight * np.abs(sent) ** 2) / max(error, 1e-30))


def check(outdir, name, minimum_symbols, minimum_packets, floor_db):
    failures = []
    symbols = read_cells(os.path.join(outdir, "cells.txt"))
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    echoes = sidecar.get("echoes", [])
    shape = rx.echo_shape(config.mode, echoes)

    # The stimulus must decode cleanly in the model, and the channel that
    # weighs the cells must be the one the model's received cells carry
    receiver = rx.make_receiver(sidecar)
    result = receiver.run(samples, sidecar.get("lead_samples", 0) or 0,
                          sidecar.get("first_symbol", 0) or 0)
    sent_packets = capture_check.read_packets(os.path.join(outdir, "packets.hex"))
    packets = result["packets"]
    sequences = [int.from_bytes(bytes(p["data"][1:5]), "big") for p in packets]
    bad = sum(1 for p, s in zip(packets, sequences)
              if p["error"] or s >= len(sent_packets) or not np.array_equal(p["data"], sent_packets[s]))
    true = rx.true_mer(result, config, echoes)
    valid = np.flatnonzero(result["valid"])
    model_true_db = rx.mer_db(true["sums"][valid]) if valid.size else float("nan")
    print(f"METRIC {name} model_packets {len(packets)} bad {bad} true_mer {model_true_db:.2f} dB "
          f"on {valid.size} symbols, channel {echoes}")
    if len(packets) < minimum_packets or bad:
        failures.append(f"model decoded {len(packets)} packets, {bad} flagged or wrong")
    if not model_true_db >= floor_db:
        failures.append(f"model's received cells {model_true_db:.2f} dB from the channel given, "
                        f"under {floor_db:.1f} dB")

    # Every equalized symbol from the rise of o_lock, weighted by |H|^2
    if len(symbols) < minimum_symbols:
        failures.append(f"{len(symbols)} equalized symbols after lock, expected at least "
                        f"{minimum_symbols}")
    indices = [symbol for symbol, _ in symbols]
    if indices and indices != list(range(indices[0], indices[0] + len(indices))):
        failures.append(f"equalized symbols after lock not consecutive: {indices}")
    if symbols:
        built = tx.build_cells(config, max(indices) + 1)
        worst = None
        for symbol, cells in symbols:
            data = built["types"][symbol] == 0
            sent = built["cells"][symbol][data]
            if cells.size != sent.size:
                failures.append(f"symbol {symbol} holds {cells.size} cells, {sent.size} sent")
                continue
            mer = weighted_mer_db(cells, sent, np.abs(shape[data]) ** 2)
            print(f"METRIC {name} symbol {symbol} mer {mer:.2f} dB")
            if worst is None or mer < worst[1]:
                worst = (symbol, mer)
            if not mer >= floor_db:
                failures.append(f"transmitted symbol {symbol} equalized at {mer:.2f} dB, "
                                f"under {floor_db:.1f} dB")
        if worst is not None:
            print(f"METRIC {name} lock_mer worst {worst[1]:.2f} dB at transmitted symbol "
                  f"{worst[0]}, first {indices[0]}, {len(symbols)} symbols, limit {floor_db:.1f}")
    for text in failures:
        print(f"FAIL {name}: {text}")
    return 1 if failures else 0


def main(name, minimum_symbols, minimum_packets, floor_db=45.0):
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    try:
        return check(sys.argv[1], name, minimum_symbols, minimum_packets, floor_db)
    except Exception as error:  # a record that cannot be read or decoded fails
        print(f"FAIL {name}: {type(error).__name__}: {error}")
        return 1
