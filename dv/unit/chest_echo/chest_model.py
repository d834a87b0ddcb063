# =============================================================================
# chest_model.py : OFDM cells and floating-point channel estimator
# =============================================================================

import os

import numpy as np

CASES = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                      "..", "..", "tests", "cases"))

NU = {"2k": 2048, "8k": 8192}
K = {"2k": 1705, "8k": 6817}
CELL_UNIT = 4096.0
GUARD_CODE = {32: 0, 16: 1, 8: 2, 4: 3}

CELL_DATA, CELL_SCATTERED, CELL_CONTINUAL, CELL_TPS = 0, 1, 2, 3

# Output t needs pilots from t - 3 to t + 3, all classified
HISTORY_FULL = 7

TAPS = 16
SET_WORDS = 512
PAIRS = TAPS // 2
COEF_SCALE = 2.0 ** 13


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def read_hex(path):
    values = []
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if text and not text.startswith("//"):
                values.append(int(text, 16))
    return values


def load_lists(mode):
    cp = read_hex(os.path.join(CASES, f"cp_{mode}.hex"))
    tps = read_hex(os.path.join(CASES, f"tps_{mode}.hex"))
    seed = read_hex(os.path.join(CASES, "seeds.hex"))[0]
    return cp, tps, seed


def load_interp():
    return read_hex(os.path.join(CASES, "interp_sets.hex"))


def interp_set(words, index):
    base = index * SET_WORDS
    taps = np.zeros((3 * (TAPS - 1) + 1, TAPS))
    for position in range(taps.shape[0]):
        for pair in range(PAIRS):
            word = words[base + position * PAIRS + pair]
            for half in range(2):
                value = (word >> (16 * half)) & 0xFFFF
                if value >= 0x8000:
                    value -= 0x10000
                taps[position, 2 * pair + half] = value / COEF_SCALE
    centre = (words[base + SET_WORDS - 1] & 0xFFFF) / 65536.0
    return taps, centre


def reference_signs(seed, count):
    # X^11 + X^2 + 1, seed bit i in stage i + 1, output from stage 11
    stages = [0] + [(seed >> i) & 1 for i in range(11)]
    signs = np.zeros(count)
    for carrier in range(count):
        out = stages[11]
        signs[carrier] = -1.0 if out else 1.0
        feedback = stages[11] ^ stages[9]
        stages = [0, feedback] + stages[1:11]
    return signs


# -----------------------------------------------------------------------------
# Transmitter and channel
# -----------------------------------------------------------------------------
def cell_types(mode, phase, cp, tps):
    count = K[mode]
    types = np.full(count, CELL_DATA)
    carriers = np.arange(count)
    types[(carriers - 3 * phase) % 12 == 0] = CELL_SCATTERED
    types[np.array(cp)] = CELL_CONTINUAL
    types[np.array(tps)] = CELL_TPS
    return types


def channel(mode, paths):
    """paths: list of (amplitude, delay in samples)"""
    count = K[mode]
    bins = np.arange(count) - (count - 1) / 2
    response = np.zeros(count, dtype=complex)
    for amplitude, delay in paths:
        response += amplitude * np.exp(-2j * np.pi * bins * delay / NU[mode])
    return response


def transmit(rng, mode, symbols, first_phase, response, cp, tps, seed, jump_at=0, gains=None):
    """jump_at: the transmitter skips one symbol before this one (0 for none).
    gains: amplitude of each symbol at the receiver, 1 for all if None."""
    count = K[mode]
    signs = reference_signs(seed, count)
    levels = np.array([-7, -5, -3, -1, 1, 3, 5, 7]) / np.sqrt(42.0)
    cells = np.zeros((symbols, count), dtype=np.int64), np.zeros((symbols, count), dtype=np.int64)
    types = np.zeros((symbols, count), dtype=np.int64)
    tps_sign = 1.0
    for symbol in range(symbols):
        phase = transmitter_phase(first_phase, symbol, jump_at)
        kinds = cell_types(mode, phase, cp, tps)
        data = rng.choice(levels, count) + 1j * rng.choice(levels, count)
        data[kinds == CELL_SCATTERED] = 4.0 / 3.0 * signs[kinds == CELL_SCATTERED]
        data[kinds == CELL_CONTINUAL] = 4.0 / 3.0 * signs[kinds == CELL_CONTINUAL]
        tps_sign *= rng.choice([-1.0, 1.0])
        data[kinds == CELL_TPS] = tps_sign * signs[kinds == CELL_TPS]
        received = response * data * CELL_UNIT * (1.0 if gains is None else gains[symbol])
        cells[0][symbol] = np.clip(np.round(received.real), -32768, 32767)
        cells[1][symbol] = np.clip(np.round(received.imag), -32768, 32767)
        types[symbol] = kinds
    return cells[0] + 1j * cells[1], types, signs


# -----------------------------------------------------------------------------
# Estimator
# -----------------------------------------------------------------------------
def transmitter_phase(first_phase, symbol, jump_at=0):
    return (first_phase + symbol + (1 if 0 < jump_at <= symbol else 0)) % 4


def expected_flags(energy, breaks, phase_run=4):
    """Pilot phase state per output symbol t = s - 3, from per-symbol offset
    powers and the symbols that carry a sequence break. phase_run is the
    number of disagreeing symbols in a row that drops the phase. Returns a
    dictionary: flags per output symbol (pilot_phase_ok, est_valid, phase of
    t, whether symbol s was classified inside a run), the status (ok, fail)
    seen at the start of every symbol, the final (ok, fail), whether the phase
    was ever dropped, the symbols whose decision dropped it, and the longest
    run of disagreeing decisions."""
    limit = max(phase_run, 1)
    history = []
    decided = ok = fail = failed = False
    phase = 0
    count = 0
    run = 0
    longest = 0
    flags = []
    status = []
    drops = []
    for s in range(len(energy)):
        status.append((ok, fail))
        if s in breaks:
            history = []
            decided = ok = fail = False
            phase = 0
            count = 0
            run = 0
        classify = decided
        phase_now = (phase + 1) % 4
        count = min(count + 1, HISTORY_FULL) if classify and ok else 0
        if s >= 3:
            flags.append((classify and ok, classify and ok and count == HISTORY_FULL,
                          (phase_now + 1) % 4 if classify else None, run > 0))
        history = [energy[s]] + history[:3]
        if len(history) == 4:
            metric = [sum(history[j][(h - j) % 4] for j in range(4)) for h in range(4)]
            winner = int(np.argmax(metric))
            if not decided:
                decided = ok = True
                phase = winner
            elif winner == (phase + 1) % 4:
                phase = winner
                ok = True
                fail = False
                run = 0
            elif not ok or run + 1 >= limit:
                longest = max(longest, run + 1)
                ok = False
                fail = failed = True
                phase = winner
                run = 0
                drops.append(s)
            else:
                phase = (phase + 1) % 4
                run += 1
                longest = max(longest, run)
    return {"flags": flags, "status": status, "final": (ok, fail), "failed": failed,
            "drops": drops, "longest": longest}


def pilot_energy(cells, types):
    """Power of the grid cells on each of the four offsets, per symbol,
    continual pilots and TPS cells left out."""
    count = cells.shape[1]
    carriers = np.arange(count)
    usable = (carriers % 3 == 0) & (types[0] != CELL_CONTINUAL) & (types[0] != CELL_TPS)
    offsets = (carriers // 3) % 4
    power = np.abs(cells) ** 2
    return np.array([[power[s][usable & (offsets == o)].sum() for o in range(4)]
                     for s in range(cells.shape[0])])


def step_factor(step, symbol, t):
    """Factor that brings a pilot of symbol to the gain of output t, for one
    step (first symbol, ratio, inverse in 2^-14) or None."""
    if step is None:
        return 1.0
    first, ratio, inverse = step
    if symbol < first <= t:
        return ratio / 2**14
    if t < first <= symbol:
        return inverse / 2**14
    return 1.0


def estimate(cells, mode, first_phase, signs, taps, centre, outputs, step=None):
    """Channel estimate of output symbols t (list), cells as complex array."""
    count = K[mode]
    last_grid = (count - 1) // 3
    grid_carriers = 3 * np.arange(last_grid + 1)
    offsets = np.arange(last_grid + 1) % 4
    estimates = {}
    for t in outputs:
        s = t + 3
        values = np.zeros(last_grid + 1, dtype=complex)
        for m in range(last_grid + 1):
            carrier = grid_carriers[m]
            phase_s = (first_phase + s) % 4
            back = (phase_s - offsets[m]) % 4
            latest = s - back
            previous = latest - 4
            raw_a = cells[latest][carrier] * 0.75 * signs[carrier] * step_factor(step, latest, t)
            raw_b = (cells[previous][carrier] * 0.75 * signs[carrier]
                     * step_factor(step, previous, t))
            d = t - previous
            values[m] = ((4 - d) * raw_b + d * raw_a) / 4
        rotated = values * np.exp(2j * np.pi * grid_carriers * centre)
        result = np.zeros(count, dtype=complex)
        for carrier in range(count):
            m = carrier // 3
            start = min(max(m - 7, 0), last_grid - (TAPS - 1))
            position = carrier - 3 * start
            result[carrier] = np.dot(taps[position], rotated[start:start + TAPS])
        estimates[t] = result * np.exp(-2j * np.pi * np.arange(count) * centre)
    return estimates


# -----------------------------------------------------------------------------
# Files for the testbench
# -----------------------------------------------------------------------------
def write_stimulus(outdir, index, mode, guard, cells, interp_set_index, cp, tps, seed, words,
                   seq_start=0, abort_cells=0, break_at=0, force=0, thresholds=(0, 0, 0),
                   extent=None, win_shift=0):
    """extent: None for no measurement, else (centre, span) in samples."""
    symbols, count = cells.shape
    valid, centre, span = (0, 0, 0) if extent is None else (1, extent[0], extent[1])
    with open(os.path.join(outdir, "config.txt"), "a") as handle:
        handle.write(f"{1 if mode == '8k' else 0} {GUARD_CODE[guard]} {symbols} {count} "
                     f"{interp_set_index} {seed} {len(cp)} {len(tps)} {seq_start} {abort_cells} "
                     f"{break_at} {force} {thresholds[0]} {thresholds[1]} {thresholds[2]} "
                     f"{valid} {centre} {span} {win_shift}\n")
    with open(os.path.join(outdir, f"cells_{index}.hex"), "w") as handle:
        for symbol in range(symbols):
            for carrier in range(count):
                value = cells[symbol][carrier]
                handle.write(f"{int(value.real) & 0xFFFF:04x}{int(value.imag) & 0xFFFF:04x}\n")
    with open(os.path.join(outdir, f"cp_{index}.hex"), "w") as handle:
        handle.writelines(f"{value:04x}\n" for value in cp)
    with open(os.path.join(outdir, f"tps_{index}.hex"), "w") as handle:
        handle.writelines(f"{value:04x}\n" for value in tps)
    with open(os.path.join(outdir, "interp.hex"), "w") as handle:
        handle.writelines(f"{value:08x}\n" for value in words)


def write_gain_step(outdir, index, step):
    """step: first symbol at the new gain, ratio and inverse in 2^-14."""
    with open(os.path.join(outdir, f"gain_{index}.txt"), "w") as handle:
        handle.write(f"{step[0]} {step[1]} {step[2]}\n")


def read_output(outdir, index):
    """Returns descriptors and beats per output symbol of one scenario."""
    symbols = []
    with open(os.path.join(outdir, f"est_{index}.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "D":
                symbols.append({"seq": int(fields[1]), "sym_idx": int(fields[2]),
                                "phase_ok": int(fields[3]), "est_valid": int(fields[4]),
                                "seq_break": int(fields[5]), "beats": []})
            elif fields[0] == "E":
                values = [int(field) for field in fields[1:]]
                symbols[-1]["beats"].append(values)
            else:
                raise ValueError(f"unparsed line {line!r}")
    for symbol in symbols:
        beats = np.array(symbol["beats"], dtype=np.int64).reshape(-1, 7)
        symbol["carrier"] = beats[:, 0]
        symbol["type"] = beats[:, 1]
        symbol["y"] = beats[:, 2] + 1j * beats[:, 3]
        symbol["h"] = beats[:, 4] + 1j * beats[:, 5]
        symbol["flags"] = beats[:, 6]
    return symbols


def read_status(outdir, index):
    with open(os.path.join(outdir, f"status_{index}.txt")) as handle:
        fields = [int(value) for value in handle.read().split()]
    names = ("phase_ok", "phase_fail", "est_valid", "symbols", "bus_wait", "bus_reads")
    return dict(zip(names, fields))


def start_scenarios(outdir):
    os.makedirs(outdir, exist_ok=True)
    open(os.path.join(outdir, "config.txt"), "w").close()


def echo_paths(mode, guard, fraction, gains):
    """Paths spread over `fraction` of the guard, centred on Ng/2 as the
    timing loop places them. gains: complex gains, first at the first path."""
    guard_len = NU[mode] / guard
    spread = fraction * guard_len
    first = (guard_len - spread) / 2
    delays = first + spread * np.linspace(0.0, 1.0, len(gains)) if len(gains) > 1 else [first]
    scale = 1.0 / np.sqrt(sum(abs(g) ** 2 for g in gains))
    return [(g * scale, d) for g, d in zip(gains, delays)]


def error_db(estimate, reference):
    error = np.mean(np.abs(estimate - reference) ** 2) / CELL_UNIT ** 2
    return 10 * np.log10(max(error, 1e-30))
