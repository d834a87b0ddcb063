#!/usr/bin/env python3
# =============================================================================
# check.py : equalizer arithmetic, CSI and stream split against numpy
# =============================================================================

import os
import sys

import numpy as np

CELL_UNIT = 4096.0
CSI_UNIT = 64
ARITH_LIMIT_DB = -60.0
CSI_REL_TOL = 0.01           # |H| estimate within 0.43 %, twice for the ratio, and rounding
CELL_DATA, CELL_TPS = 0, 3


def read_lines(path, tag, width):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] != tag or len(fields) != width + 1:
                raise ValueError(f"unparsed line {line!r}")
            rows.append([int(field) for field in fields[1:]])
    return np.array(rows, dtype=np.int64).reshape(-1, width)


def main():
    outdir = sys.argv[1]
    records = np.load(os.path.join(outdir, "expected.npy"), allow_pickle=True)
    eq = read_lines(os.path.join(outdir, "eq.txt"), "Q", 7)
    tps = read_lines(os.path.join(outdir, "tps.txt"), "T", 5)
    failures = []

    eq_at = 0
    tps_at = 0
    previous_mean = None
    errors = []
    csi_worst = 0.0
    saturated = 0
    seq = None
    for index, record in enumerate(records):
        types = record["types"]
        y = record["y"]
        h = record["h"]
        if record["flush"]:
            previous_mean = None
        data = types == CELL_DATA
        count = int(data.sum())
        rows = eq[eq_at:eq_at + count]
        eq_at += count
        tps_count = int((types == CELL_TPS).sum())
        tps_rows = tps[tps_at:tps_at + tps_count]
        tps_at += tps_count
        if len(rows) != count or len(tps_rows) != tps_count:
            failures.append(f"symbol {index}: {len(rows)} data and {len(tps_rows)} TPS cells out")
            break

        # framing and descriptors
        seq = rows[0][0]
        if np.any(rows[:, 0] != seq) or np.any(tps_rows[:, 0] != seq):
            failures.append(f"symbol {index}: descriptor changes inside the symbol")
        if rows[0][2] != 1 or np.any(rows[1:, 2] != 0) or rows[-1][3] != 1 or np.any(rows[:-1, 3]):
            failures.append(f"symbol {index}: data first/last flags wrong")
        if tps_rows[0][1] != 1 or np.any(tps_rows[1:, 1]) or tps_rows[-1][2] != 1 \
                or np.any(tps_rows[:-1, 2]):
            failures.append(f"symbol {index}: TPS first/last flags wrong")
        if np.any(tps_rows[:, 3] != y[types == CELL_TPS].real) \
                or np.any(tps_rows[:, 4] != y[types == CELL_TPS].imag):
            failures.append(f"symbol {index}: TPS cells changed")
        if np.any(rows[:, 1] != record["valid"]):
            failures.append(f"symbol {index}: est_valid not passed through")

        # z against Y conj(H) / |H|^2 in floating point
        z_hw = rows[:, 4] + 1j * rows[:, 5]
        hd = h[data]
        yd = y[data]
        power = np.abs(hd) ** 2
        z_ref = np.where(power > 0, yd * np.conj(hd) / np.where(power > 0, power, 1.0), 0.0) \
            * CELL_UNIT
        clipped = (np.abs(z_ref.real) > 32767) | (np.abs(z_ref.imag) > 32767)
        saturated += int(clipped.sum())
        z_exp = np.clip(z_ref.real, -32768, 32767) + 1j * np.clip(z_ref.imag, -32768, 32767)
        # relative precision 1e-4 of |z| on the component that did not clip
        tolerance = 2.0 + 1e-4 * np.abs(z_ref[clipped])
        if np.any(np.abs(z_hw[clipped].real - z_exp[clipped].real) > tolerance) \
                or np.any(np.abs(z_hw[clipped].imag - z_exp[clipped].imag) > tolerance):
            failures.append(f"symbol {index}: saturated cells wrong")
        if np.any(z_hw[power == 0] != 0):
            failures.append(f"symbol {index}: zero estimate does not give zero")
        inside = ~clipped & (power > 0)
        errors.append(np.abs(z_hw[inside] - z_ref[inside]) ** 2)

        # CSI against 64 |H| / mean |H| of the previous symbol's data cells
        csi_hw = rows[:, 6]
        magnitude = np.abs(hd)
        if previous_mean is None or previous_mean == 0:
            csi_ref = np.full(count, float(CSI_UNIT))
        else:
            csi_ref = np.minimum(CSI_UNIT * magnitude / previous_mean, 255.0)
        deviation = np.abs(csi_hw - csi_ref)
        limit = 1.0 + CSI_REL_TOL * csi_ref
        csi_worst = max(csi_worst, float(np.max(deviation / limit)))
        if np.any(deviation > limit):
            bad = int(np.argmax(deviation - limit))
            failures.append(f"symbol {index}: CSI {csi_hw[bad]} against {csi_ref[bad]:.2f}")
        previous_mean = float(np.mean(magnitude))

    if eq_at != len(eq) or tps_at != len(tps):
        failures.append(f"{len(eq) - eq_at} data and {len(tps) - tps_at} TPS cells left over")
    if errors:
        error = np.concatenate(errors)
        error_db = 10 * np.log10(np.mean(error) / CELL_UNIT ** 2)
        worst_lsb = float(np.sqrt(np.max(error)))
        print(f"METRIC eqm_arith_err_db {error_db:.1f}")
        print(f"METRIC eqm_arith_worst_lsb {worst_lsb:.2f}")
        print(f"METRIC eqm_saturated_cells {saturated}")
        print(f"METRIC eqm_csi_worst_of_tolerance {csi_worst:.2f}")
        if error_db > ARITH_LIMIT_DB:
            failures.append(f"arithmetic error {error_db:.1f} dB")
    else:
        failures.append("nothing measured")
    for failure in failures[:20]:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
