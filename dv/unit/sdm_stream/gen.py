#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus and expected pairs for the demapper stream test
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

SEED = 7
CONSTELLATIONS = ("qpsk", "16qam", "64qam")
RATES = ("1/2", "2/3", "3/4", "5/6", "7/8")
BITS = {"qpsk": 2, "16qam": 4, "64qam": 6}
ASK = {"qpsk": 2.0, "16qam": 10.0, "64qam": 42.0}
CELLS = {"2k": 1512, "8k": 6048}
BLOCK = 126
PUNCTURE = {
    "1/2": ((1,), (1,)),
    "2/3": ((1, 0), (1, 1)),
    "3/4": ((1, 0, 1), (1, 1, 0)),
    "5/6": ((1, 0, 1, 0, 1), (1, 1, 0, 1, 0)),
    "7/8": ((1, 0, 0, 0, 1, 0, 1), (1, 1, 1, 1, 0, 1, 0)),
}
TABLE_IDS = {"hq_2k": 0, "hq_8k": 1, "perm_qpsk": 2, "perm_16qam": 3, "perm_64qam": 4}


def read_hex(path):
    with open(path) as handle:
        return np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def load_tables():
    names = ("hq_2k", "hq_8k", "perm_qpsk", "perm_16qam", "perm_64qam")
    return {name: read_hex(os.path.join(CASES, name + ".hex")) for name in names}


# -----------------------------------------------------------------------------
# Reference demapper
# -----------------------------------------------------------------------------
def soft_metrics(z, csi, constellation):
    # Returns soft values of one cell word, index i = bit i (y0 first)
    per_axis = BITS[constellation] // 2
    out = np.zeros(2 * per_axis)
    for axis, value in enumerate((z.real, z.imag)):
        metric = value / 4096.0 * np.sqrt(ASK[constellation])
        for level in range(per_axis):
            m = per_axis - 1 - level
            if level > 0:
                metric = 2.0 ** (m + 1) - abs(metric)
            out[2 * level + axis] = metric
    return np.clip(np.round(4.0 * out * csi / 64.0), -15, 15)


def depuncture(softs, erasures, rate):
    x_row, y_row = PUNCTURE[rate]
    pairs = []
    position = 0
    step = 0
    while position < len(softs):
        pair = [0, 0, 1, 1]
        if x_row[step]:
            pair[0], pair[2] = softs[position], erasures[position]
            position += 1
        if y_row[step]:
            pair[1], pair[3] = softs[position], erasures[position]
            position += 1
        pairs.append(pair)
        step = (step + 1) % len(x_row)
    return pairs


def readout_pairs(symbol, clean_cells, tables):
    # clean_cells: number of leading cells read clean, the rest are erased
    constellation = symbol["const"]
    width = BITS[constellation]
    count = CELLS[symbol["mode"]]
    perm = tables["perm_" + constellation]
    softs = np.zeros(count * width)
    erasures = np.ones(count * width, dtype=np.int64)
    for q in range(clean_cells):
        word = soft_metrics(symbol["z"][q], symbol["csi"][q], constellation)
        softs[q * width:(q + 1) * width] = word
        erasures[q * width:(q + 1) * width] = 0
    softs = np.where(erasures == 1, 0, softs)

    # Write soft j to position n
    block_bits = BLOCK * width
    serial = np.zeros_like(softs)
    serial_erase = np.ones_like(erasures)
    for base in range(0, count * width, block_bits):
        serial[base + perm] = softs[base:base + block_bits]
        serial_erase[base + perm] = erasures[base:base + block_bits]
    pairs = depuncture(serial.astype(np.int64), serial_erase, symbol["rate"])
    if pairs:
        for pair in pairs:
            pair.insert(0, 0)
        pairs[0][0] = symbol["seq_break"]
    return pairs


# -----------------------------------------------------------------------------
# Symbol plan
# -----------------------------------------------------------------------------
def symbol_plan():
    # Position 7 is short with its last flag, position 11 short without it,
    # and position 2 has the right count but no last flag. The long gap after
    # position 12 lets the erased cells owed for position 11 drain. Position 5,
    # the first after the flush, is stamped as before the pilot-phase decision
    # with the parity of its successor, so its readout is erased.
    plan = []
    index = 0
    for position in range(17):
        constellation = CONSTELLATIONS[(position // 5) % 3]
        rate = RATES[position % 5]
        if position == 13:
            index += 1                      # a lost symbol repeats the parity
        stamped = index + 1 if position == 5 else index
        plan.append({"mode": "2k", "const": constellation, "rate": rate,
                     "sym_idx": stamped % 68, "seq_break": int(position in (0, 5, 10, 13)),
                     "count": {7: 1500, 11: 1400}.get(position, CELLS["2k"]),
                     "flush_after": int(position == 4),
                     "last_flag": int(position not in (2, 11)),
                     "gap": 5000 if position == 12 else 1000})
        index += 1
    plan.append({"mode": "8k", "const": "64qam", "rate": "7/8", "sym_idx": index % 68,
                 "seq_break": 1, "count": CELLS["8k"], "flush_after": 0,
                 "last_flag": 1, "gap": 1000})
    index += 1
    plan.append({"mode": "8k", "const": "16qam", "rate": "2/3", "sym_idx": index % 68,
                 "seq_break": 0, "count": CELLS["8k"], "flush_after": 0,
                 "last_flag": 1, "gap": 1000})
    index += 1
    plan.append({"mode": "8k", "const": "qpsk", "rate": "5/6", "sym_idx": index % 68,
                 "seq_break": 0, "count": CELLS["8k"], "flush_after": 0,
                 "last_flag": 1, "gap": 1000})
    return plan


def make_cells(rng, symbol):
    # Cells near constellation points, a few far out to reach saturation
    count = CELLS[symbol["mode"]]
    levels = 2 ** (BITS[symbol["const"]] // 2)
    scale = 4096.0 / np.sqrt(ASK[symbol["const"]])
    re = rng.integers(0, levels, count) * 2 - (levels - 1)
    im = rng.integers(0, levels, count) * 2 - (levels - 1)
    z = (re + rng.normal(0, 0.6, count)) * scale + 1j * (im + rng.normal(0, 0.6, count)) * scale
    wild = rng.random(count) < 0.03
    z[wild] = rng.uniform(-32768, 32767, wild.sum()) + 1j * rng.uniform(-32768, 32767, wild.sum())
    z = np.clip(np.round(z.real), -32768, 32767) + 1j * np.clip(np.round(z.imag), -32768, 32767)
    csi = np.where(rng.random(count) < 0.5, rng.integers(40, 90, count), rng.integers(0, 256, count))
    return z, csi


def interleave(values, hq, sym_idx):
    # Transmitter side: even y[H(q)] = y'[q], odd y[q] = y'[H(q)]
    out = np.empty_like(values)
    if sym_idx % 2 == 0:
        out[hq] = values
    else:
        out[:] = values[hq]
    return out


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    tables = load_tables()
    plan = symbol_plan()

    # Stimulus in carrier order
    with open(os.path.join(outdir, "symbols.txt"), "w") as sym_file, \
         open(os.path.join(outdir, "beats.hex"), "w") as beat_file:
        for symbol in plan:
            z, csi = make_cells(rng, symbol)
            symbol["z"], symbol["csi"] = z, csi
            hq = tables["hq_" + symbol["mode"]]
            sent_z = interleave(z, hq, symbol["sym_idx"])
            sent_csi = interleave(csi, hq, symbol["sym_idx"])
            sym_file.write(f"{int(symbol['mode'] == '8k')} {CONSTELLATIONS.index(symbol['const'])} "
                           f"{RATES.index(symbol['rate'])} {symbol['sym_idx']} "
                           f"{symbol['seq_break']} {symbol['count']} {symbol['flush_after']} "
                           f"{symbol['last_flag']} {symbol['gap']}\n")
            for k in range(symbol["count"]):
                beat_file.write(f"{int(sent_z[k].real) & 0xFFFF:04x} {int(sent_z[k].imag) & 0xFFFF:04x} "
                                f"{int(sent_csi[k]):02x}\n")

    # Readout rules: symbol s is read during s + 1, clean only if both counts
    # hold, the parity alternates and the mode is kept. A symbol followed by a
    # flush is never read.
    expected = []
    erased_symbols = 0
    for position in range(len(plan) - 1):
        symbol, successor = plan[position], plan[position + 1]
        good = symbol["count"] == CELLS[symbol["mode"]]
        if symbol["flush_after"]:
            # A flush empties the store and clears the counter
            erased_symbols = 0
            continue
        if not good:
            erased_symbols += 1
        clean = (good and symbol["sym_idx"] % 2 != successor["sym_idx"] % 2
                 and symbol["mode"] == successor["mode"])
        clean_cells = min(successor["count"], CELLS[symbol["mode"]]) if clean else 0
        expected += readout_pairs(symbol, clean_cells, tables)

    with open(os.path.join(outdir, "expected_pairs.txt"), "w") as handle:
        for pair in expected:
            handle.write(" ".join(str(int(v)) for v in pair) + "\n")

    # Configuration traffic, load before the stream and read back during it
    with open(os.path.join(outdir, "cfg_load.txt"), "w") as handle:
        for name, table_id in TABLE_IDS.items():
            for address, value in enumerate(tables[name]):
                handle.write(f"1 {table_id} {address} {int(value)}\n")
    with open(os.path.join(outdir, "cfg_run.txt"), "w") as handle:
        for name, table_id in TABLE_IDS.items():
            values = tables[name]
            picks = rng.choice(values.size, min(400, values.size), replace=False)
            for address in picks:
                handle.write(f"0 {table_id} {address} {int(values[address])}\n")
                handle.write(f"1 {table_id} {address} {int(values[address])}\n")
        # Requests outside the tables read as zero
        handle.write(f"0 5 3 0\n0 0 {CELLS['2k']} 0\n0 4 756 0\n")

    with open(os.path.join(outdir, "summary.txt"), "w") as handle:
        handle.write(f"{len(plan)} {len(expected)} {erased_symbols}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
