#!/usr/bin/env python3
# =============================================================================
# check.py : estimate noise of the block against the model's
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import numpy as np  # noqa: E402

import budget_check as budget  # noqa: E402
from model import rx, tx  # noqa: E402
from model.common import CELL_UNIT, K, NU  # noqa: E402

NAME = "top_2k_chest_noise"
LIMIT_DB = 0.5


def block_figures(outdir, config, cells, types, frequencies, nu):
    # Cell noise and estimate error of the boundary dump, both against a
    # gain and delay fitted to each symbol's own cells
    streams = budget.read_streams(os.path.join(outdir, "boundary.txt"))
    data_cells = int(np.count_nonzero(types[0] == 0))
    noise = error = 0.0
    count = 0
    for seq, rows in streams["Q"].items():
        estimates = streams["E"].get(seq, [])
        if len(rows) != data_cells or len(estimates) != K[config.mode] or estimates[0][7] != 1:
            continue
        z = budget.complex_column(rows, 1, 2) / CELL_UNIT
        phase = rows[0][5] % 4
        sent = min((np.sum(np.abs(z - cells[s][types[s] == 0]) ** 2), s)
                   for s in range(cells.shape[0]) if s % 4 == phase)[1]
        y = budget.complex_column(estimates, 2, 3)
        h = budget.complex_column(estimates, 4, 5)
        model, gain = budget.fit_symbol(y, cells[sent], frequencies, nu)
        noise += np.mean(np.abs(y - model) ** 2) / abs(gain) ** 2
        error += np.mean(np.abs(h - model / cells[sent]) ** 2) / abs(gain) ** 2
        count += 1
    return noise, error, count


def model_figures(result, config, frequencies, nu):
    rows = np.flatnonzero(result["valid"])
    index = result["frame_index"]
    cells = tx.build_cells(config, int(index[-1]) + 1)["cells"][index]
    noise = error = 0.0
    for row in rows:
        y = result["carriers"][row]
        model, gain = budget.fit_symbol(y, cells[row], frequencies, nu)
        noise += np.mean(np.abs(y - model) ** 2) / abs(gain) ** 2
        error += np.mean(np.abs(result["channel"][row] - model / cells[row]) ** 2) / abs(gain) ** 2
    return noise, error, rows.size


def main(outdir):
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    nu = NU[config.mode]
    frequencies = np.arange(K[config.mode]) - (K[config.mode] - 1) // 2
    built = tx.build_cells(config, int(sidecar["symbols"]) + 8)

    result = rx.make_receiver(sidecar).run(samples, sidecar.get("lead_samples", 0) or 0,
                                           sidecar.get("first_symbol", 0) or 0)
    figures = {"block": block_figures(outdir, config, built["cells"], built["types"],
                                      frequencies, nu),
               "model": model_figures(result, config, frequencies, nu)}

    failures = []
    ratios = {}
    for source, (noise, error, count) in figures.items():
        if count < budget.MIN_SYMBOLS:
            failures.append(f"{source}: {count} symbols, expected at least {budget.MIN_SYMBOLS}")
            continue
        ratios[source] = budget.db(error / noise)
        print(f"METRIC {NAME} {source}_cell_noise_db {budget.db(noise / count):.2f} "
              f"{source}_estimate_db {budget.db(error / count):.2f} "
              f"{source}_noise_gain_db {ratios[source]:.2f} symbols {count}")
    if len(ratios) == 2:
        difference = ratios["block"] - ratios["model"]
        print(f"METRIC {NAME} noise_gain_difference_db {difference:+.2f} limit {LIMIT_DB}")
        if abs(difference) > LIMIT_DB:
            failures.append(f"estimate noise gain {ratios['block']:.2f} dB against the "
                            f"model's {ratios['model']:.2f} dB")
    for text in failures:
        print(f"FAIL {NAME}: {text}")
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        sys.exit(2)
    sys.exit(main(sys.argv[1]))
