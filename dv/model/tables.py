# =============================================================================
# tables.py : configuration table loading and rule checks
# =============================================================================

import os

import numpy as np

from .common import (BITS_PER_CELL, BLOCK_CELLS, CP_CLASS_COUNT, CP_COUNT, K,
                     NMAX, TPS_COUNT)

SEED_WIDTHS = (11, 15, 16)
PERM_NAMES = {"qpsk": "perm_qpsk", "16qam": "perm_16qam", "64qam": "perm_64qam"}


# -----------------------------------------------------------------------------
# File access
# -----------------------------------------------------------------------------
def read_hex(path):
    values = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            try:
                values.append(int(text, 16))
            except ValueError:
                raise ValueError(f"{path}:{number}: not a hex value: {text!r}")
    return np.array(values, dtype=np.int64)


def write_hex(path, values, digits):
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{int(value):0{digits}x}\n")


class Tables:
    def __init__(self, directory):
        self.directory = directory
        self.cp = {m: read_hex(os.path.join(directory, f"cp_{m}.hex")) for m in ("2k", "8k")}
        self.tps = {m: read_hex(os.path.join(directory, f"tps_{m}.hex")) for m in ("2k", "8k")}
        self.hq = {m: read_hex(os.path.join(directory, f"hq_{m}.hex")) for m in ("2k", "8k")}
        self.perm = {c: read_hex(os.path.join(directory, f"{n}.hex")) for c, n in PERM_NAMES.items()}
        seeds = read_hex(os.path.join(directory, "seeds.hex"))
        self.pilot_seed = int(seeds[0])
        self.dispersal_seed = int(seeds[1])
        self.tps_sync = int(seeds[2])
        self.tps_layout = read_tps_layout(os.path.join(directory, "tps_layout.txt"))


def read_tps_layout(path):
    # Fields as {name: (first, width, value)} and the parity generator
    fields = {}
    generator = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("//"):
                continue
            parts = text.split()
            if len(parts) != 4:
                raise ValueError(f"{path}:{number}: expected name, first, width and value")
            name, first, width, value = parts[0], int(parts[1]), int(parts[2]), int(parts[3], 16)
            if name == "generator":
                generator = value
            else:
                fields[name] = (first, width, value)
    if generator is None or generator.bit_length() != 15:
        raise ValueError(f"{path}: no 15-bit parity generator")
    return {"fields": fields, "generator": generator}


def load_tables(directory):
    return Tables(directory)


# -----------------------------------------------------------------------------
# Cell layout
# -----------------------------------------------------------------------------
def cell_types(mode, symbol, cp, tps):
    # 0 data, 1 scattered pilot, 2 continual pilot, 3 TPS
    carriers = np.arange(K[mode])
    types = np.zeros(K[mode], dtype=np.int8)
    types[np.asarray(tps, dtype=np.int64)] = 3
    types[np.asarray(cp, dtype=np.int64)] = 2
    types[(carriers - 3 * (symbol % 4)) % 12 == 0] = 1
    return types


# -----------------------------------------------------------------------------
# Rule checks
# -----------------------------------------------------------------------------
def _check_spread(name, values, extent, violations):
    if values.size == 0:
        return
    eighths = set((values * 8) // extent)
    missing = sorted(set(range(8)) - eighths)
    if missing:
        violations.append(f"{name}: no entry in band eighths {missing}")


def _check_ascending(name, values, violations):
    if values.size > 1 and np.any(np.diff(values) <= 0):
        violations.append(f"{name}: not strictly ascending")


def _check_permutation(name, values, size, violations):
    if values.size != size:
        violations.append(f"{name}: {values.size} entries, expected {size}")
        return
    if not np.array_equal(np.sort(values), np.arange(size)):
        violations.append(f"{name}: not a permutation of 0..{size - 1}")


def check_carrier_sets(mode, cp, tps, violations, cp_name=None, tps_name=None):
    cp_name = cp_name or f"cp_{mode}"
    tps_name = tps_name or f"tps_{mode}"
    extent = K[mode]

    # Continual pilots
    if cp.size != CP_COUNT[mode]:
        violations.append(f"{cp_name}: {cp.size} entries, expected {CP_COUNT[mode]}")
    _check_ascending(cp_name, cp, violations)
    if np.any((cp < 0) | (cp >= extent)):
        violations.append(f"{cp_name}: entry outside 0..{extent - 1}")
    if np.any(cp % 3 != 0):
        violations.append(f"{cp_name}: entry not a multiple of 3")
    counts = tuple(int(np.sum(cp % 12 == 3 * c)) for c in range(4))
    if counts != CP_CLASS_COUNT[mode]:
        violations.append(f"{cp_name}: counts on k mod 12 = 0, 3, 6, 9 are {counts}, "
                          f"expected {CP_CLASS_COUNT[mode]}")
    if 0 not in cp or extent - 1 not in cp:
        violations.append(f"{cp_name}: carriers 0 and {extent - 1} must both be present")
    _check_spread(cp_name, cp, extent, violations)

    # TPS carriers
    if tps.size != TPS_COUNT[mode]:
        violations.append(f"{tps_name}: {tps.size} entries, expected {TPS_COUNT[mode]}")
    _check_ascending(tps_name, tps, violations)
    if np.any((tps < 0) | (tps >= extent)):
        violations.append(f"{tps_name}: entry outside 0..{extent - 1}")
    if np.any(tps % 3 == 0):
        violations.append(f"{tps_name}: entry on a multiple of 3")
    if np.intersect1d(tps, cp).size:
        violations.append(f"{tps_name}: entry on a continual pilot")
    _check_spread(tps_name, tps, extent, violations)

    # Data cells per symbol, the consequence the rules above protect
    if not violations:
        for phase in range(4):
            types = cell_types(mode, phase, cp, tps)
            data = int(np.sum(types == 0))
            if data != NMAX[mode]:
                violations.append(f"{cp_name}/{tps_name}: {data} data cells on symbol "
                                  f"phase {phase}, expected {NMAX[mode]}")


def check_tables(directory, files=None):
    files = files or {}
    violations = []

    def path(name):
        return files.get(name, os.path.join(directory, f"{name}.hex"))

    def load(name):
        try:
            return read_hex(path(name))
        except (OSError, ValueError) as error:
            violations.append(f"{name}: cannot read ({error})")
            return None

    # Carrier positions
    for mode in ("2k", "8k"):
        cp = load(f"cp_{mode}")
        tps = load(f"tps_{mode}")
        if cp is not None and tps is not None:
            local = []
            check_carrier_sets(mode, cp, tps, local)
            violations.extend(local)

    # Symbol interleaver
    for mode in ("2k", "8k"):
        hq = load(f"hq_{mode}")
        if hq is not None:
            _check_permutation(f"hq_{mode}", hq, NMAX[mode], violations)
            if hq.size == NMAX[mode] and np.array_equal(hq, np.arange(NMAX[mode])):
                violations.append(f"hq_{mode}: identity permutation")

    # Bit permutations
    for constellation, name in PERM_NAMES.items():
        perm = load(name)
        if perm is not None:
            _check_permutation(name, perm, BLOCK_CELLS * BITS_PER_CELL[constellation], violations)

    # Seeds
    seeds = load("seeds")
    if seeds is not None:
        if seeds.size != len(SEED_WIDTHS):
            violations.append(f"seeds: {seeds.size} lines, expected {len(SEED_WIDTHS)}")
        for line, (value, width) in enumerate(zip(seeds, SEED_WIDTHS)):
            if value <= 0 or value >= (1 << width):
                violations.append(f"seeds: line {line} outside 1..{(1 << width) - 1}")
            elif value == (1 << width) - 1:
                violations.append(f"seeds: line {line} is all ones")

    return violations
