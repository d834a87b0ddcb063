#!/usr/bin/env python3
# =============================================================================
# doppler_readout.py : floating-point reference of the Doppler readout
# =============================================================================

import argparse
import os
import re
import sys

if __name__ == "__main__" and not __package__:
    sys.dont_write_bytecode = True
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    import model  # noqa: F401
    __package__ = "model"

import numpy as np
from scipy.special import j0

from .common import K, NU, PILOT_BOOST
from .tx import carrier_bins

SPREAD_UNIT = 2 ** 16
BASEBAND_RATE = 64e6 / 7
OSCILLATORS = 16
RNG_MASK = (1 << 64) - 1

# First zero of J0(2x), where the lag-2 coherence ends its first lobe
J0_FIRST_ZERO = 2.404825557695773
SPREAD_TOP = J0_FIRST_ZERO / (4 * np.pi) * SPREAD_UNIT

# Requirement on each reading, and the class bounds of the interface
READING_TOLERANCE = 0.2
READING_FLOOR_HZ = 10.0
MODERATE_ENTER = 576

# Accuracy of the block against the model, tracking datasheet table
ACCURACY_SHARE = 0.01
ACCURACY_LSB = 32

# Unit of the descriptor's gain_inverse
GAIN_UNIT = 2 ** 14


def symbol_seconds(mode, guard=0.25, bandwidth_mhz=8):
    return NU[mode] * (1 + guard) / (BASEBAND_RATE * bandwidth_mhz / 8)


def spread_of_hertz(mode, hertz, guard=0.25, bandwidth_mhz=8):
    return hertz * symbol_seconds(mode, guard, bandwidth_mhz) * SPREAD_UNIT


def hertz_of_spread(mode, spread, guard=0.25, bandwidth_mhz=8):
    return spread / SPREAD_UNIT / symbol_seconds(mode, guard, bandwidth_mhz)


def reading_limit(hertz):
    return max(READING_TOLERANCE * hertz, READING_FLOOR_HZ)


# -----------------------------------------------------------------------------
# Readout
# -----------------------------------------------------------------------------
def loss_of_spread(spread):
    """q of a classical spectrum, 1 - (J0(2·2πx)/J0(2πx))^2 with x = f_D·Ts."""
    x = 2 * np.pi * np.asarray(spread, dtype=np.float64) / SPREAD_UNIT
    return 1 - (j0(2 * x) / j0(x)) ** 2


def spread_of_loss(loss):
    """Spread at which the classical spectrum gives q, by bisection over the
    first lobe of the lag-2 coherence. q at or below 0 reads 0."""
    loss = np.atleast_1d(np.asarray(loss, dtype=np.float64))
    low = np.zeros(loss.shape)
    high = np.full(loss.shape, SPREAD_TOP)
    for _ in range(60):
        middle = (low + high) / 2
        below = loss_of_spread(middle) < loss
        low = np.where(below, middle, low)
        high = np.where(below, high, middle)
    return np.where(loss > 0, (low + high) / 2, 0.0)


def block_sums(pilots, taken):
    """Lag-1 and lag-2 products of each pass summed over the pilots.

    pilots holds one row of rotated pilots per pass in arrival order. A pass
    adds only when it and the pass before it are taken, and its lag-2 term
    uses the pilots of two passes back whatever that pass was."""
    pilots = np.asarray(pilots)
    taken = np.asarray(taken, dtype=bool)
    lag1 = np.zeros(len(pilots), complex)
    lag2 = np.zeros(len(pilots), complex)
    lag1[1:] = np.sum(pilots[1:] * np.conj(pilots[:-1]), axis=1)
    lag2[2:] = np.sum(pilots[2:] * np.conj(pilots[:-2]), axis=1)
    adds = np.zeros(len(pilots), bool)
    adds[2:] = taken[2:] & taken[1:-1]
    return lag1, lag2, adds


def gain_factors(steps, inverses):
    """Factor that brings each pass to the gain of the first pass, the
    running product of the gain_inverse fields of the passes that carry a
    step. A field of 0 is no step."""
    inverses = np.asarray(inverses, dtype=np.float64)
    stepped = np.asarray(steps, dtype=bool) & (inverses > 0)
    return np.cumprod(np.where(stepped, inverses / GAIN_UNIT, 1.0))


def readouts(pilots, taken, avg_log2, first=0, factors=None):
    """Every block of 2^n adding passes from pass `first`, each as
    (last pass, spread, q). With factors, the pilots of each pass are first
    brought to one gain, which leaves q free of the described steps."""
    pilots = np.asarray(pilots)
    if factors is not None:
        pilots = pilots * np.asarray(factors)[:len(pilots), None]
    lag1, lag2, adds = block_sums(pilots, taken)
    rows = np.flatnonzero(adds[first:]) + first
    size = 1 << avg_log2
    blocks = []
    for start in range(0, len(rows) - size + 1, size):
        chosen = rows[start:start + size]
        c1, c2 = lag1[chosen].sum(), lag2[chosen].sum()
        loss = 1 - abs(c2) ** 2 / abs(c1) ** 2
        blocks.append((int(chosen[-1]), float(spread_of_loss(loss)[0]), loss))
    return blocks


def pooled_readout(pilot_sets, avg_log2):
    """One reading over the sums of several channels of 2^n passes each."""
    c1 = c2 = 0
    size = 1 << avg_log2
    for pilots in pilot_sets:
        lag1, lag2, adds = block_sums(pilots, np.ones(len(pilots), bool))
        chosen = np.flatnonzero(adds)[:size]
        c1, c2 = c1 + lag1[chosen].sum(), c2 + lag2[chosen].sum()
    return float(spread_of_loss(1 - abs(c2) ** 2 / abs(c1) ** 2)[0])


# -----------------------------------------------------------------------------
# Testbench channel
# -----------------------------------------------------------------------------
class TestbenchRng:
    """The testbench's xorshift64* generator, so that a stage's seed gives
    the same draws here."""

    def __init__(self, seed):
        self.state = (seed ^ 0x9E3779B97F4A7C15) & RNG_MASK or 1

    def next64(self):
        state = self.state
        state ^= state >> 12
        state ^= (state << 25) & RNG_MASK
        state ^= state >> 27
        self.state = state
        return (state * 0x2545F4914F6CDD1D) & RNG_MASK

    def uniform(self):
        return ((self.next64() >> 11) + 0.5) / 2.0 ** 53


class RayleighPaths:
    """Sum-of-sinusoids paths of the Rayleigh stage, drawn in its order."""

    def __init__(self, seed, delays, dopplers, sample_rate=BASEBAND_RATE, powers_db=None):
        rng = TestbenchRng(seed)
        self.delays = np.asarray(delays)
        self.powers = 10 ** (np.zeros(len(delays)) if powers_db is None
                             else np.asarray(powers_db) / 10)
        self.steps = np.zeros((len(delays), OSCILLATORS))
        self.phase_i = np.zeros((len(delays), OSCILLATORS))
        self.phase_q = np.zeros((len(delays), OSCILLATORS))
        for path, doppler in enumerate(dopplers):
            for n in range(OSCILLATORS):
                alpha = (2 * np.pi * (n + 1) - np.pi + 2 * np.pi * rng.uniform() / 4) / (
                    4 * OSCILLATORS)
                self.steps[path, n] = 2 * np.pi * doppler * np.cos(alpha) / sample_rate
                self.phase_i[path, n] = 2 * np.pi * rng.uniform()
                self.phase_q[path, n] = 2 * np.pi * rng.uniform()

    def window_gains(self, starts, length):
        """Mean gain of each path over `length` samples from each start, in
        closed form, as the FFT of that window sees it on its own carrier."""
        starts = np.asarray(starts, dtype=np.float64)
        steps = self.steps[:, None, :]
        half = steps / 2
        with np.errstate(invalid="ignore", divide="ignore"):
            kernel = np.where(half == 0, 1.0, np.sin(length * half) / (length * np.sin(half)))
        centre = steps * (starts[None, :, None] + (length - 1) / 2)
        real = np.sum(kernel * np.cos(centre + self.phase_i[:, None, :]), axis=2)
        imag = np.sum(kernel * np.sin(centre + self.phase_q[:, None, :]), axis=2)
        scale = np.sqrt(self.powers / OSCILLATORS)[:, None]
        return (real + 1j * imag) * scale

    def response(self, gains, carriers, mode):
        """Channel at the given carriers of each symbol, nominal frame."""
        signed = np.asarray(carriers) - (K[mode] - 1) // 2
        steer = np.exp(-2j * np.pi * np.outer(self.delays, signed) / NU[mode])
        return np.einsum("ps,pk->sk", gains, steer)


def synthetic_pilots(mode, hertz, cn_db, symbols, seed, delays=(0, 250)):
    """Continual pilots of the team's set through paths of the testbench's
    sum of sinusoids at hertz, with noise at cn_db on each pilot."""
    from .tables import read_hex
    here = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    carriers = read_hex(os.path.join(here, "tests", "cases", f"cp_{mode}.hex"))
    paths = RayleighPaths(seed, delays, [hertz] * len(delays))
    period = NU[mode] * 5 // 4
    gains = paths.window_gains(np.arange(symbols) * period + period - NU[mode], NU[mode])
    pilots = paths.response(gains, carriers, mode) * PILOT_BOOST / np.sqrt(len(delays))
    rng = np.random.default_rng(seed)
    sigma = np.sqrt(10 ** (-cn_db / 10) / 2)
    noise = rng.standard_normal(pilots.shape) + 1j * rng.standard_normal(pilots.shape)
    return pilots + sigma * noise


# -----------------------------------------------------------------------------
# Capture of a readout test
# -----------------------------------------------------------------------------
# Rayleigh stage seed of cdm_doppler_test at run seed 1
TEST_SEED = 1
RAYLEIGH_SEED = TEST_SEED * 11 + 5
SEQ_SPAN = 256
SOURCES = ("true channel", "model pilots", "block pilots", "block estimates")
STEPS_OUT = "block pilots, steps out"


def read_dump(path, cp, carriers):
    """Whole W windows as (key, samples), and per carrier pass the bins N,
    rotated cells R and estimates E (y, h) at the continual pilots, by key.
    A bin pass also keeps the gain_step and gain_inverse of its descriptor,
    or None where the dump does not carry them. A key is the flush count and
    the 8-bit seq unwrapped within it. A pass cut by a flush or by the end of
    the file is dropped."""
    order = {int(c): i for i, c in enumerate(cp)}
    windows = []
    streams = {tag: {} for tag in "NRE"}
    current = {tag: None for tag in "NRE"}
    last = {tag: None for tag in "WNRE"}
    epoch, flushed = 0, False
    window = None

    def key_of(tag, seq):
        previous = last[tag]
        unwrapped = seq if previous is None else previous + ((seq - previous) % SEQ_SPAN)
        last[tag] = unwrapped
        return (epoch, unwrapped)

    with open(path) as handle:
        for line in handle:
            tag = line[0]
            if tag == "F":
                if not flushed:
                    epoch += 1
                    last = {key: None for key in "WNRE"}
                flushed = True
                window = None
                current = {key: None for key in "NRE"}
                continue
            flushed = False
            if tag == "W":
                fields = line.split()
                if fields[1] == "1":
                    window = [key_of("W", int(fields[4])), []]
                    windows.append(window)
                if window is not None:
                    window[1].append(complex(int(fields[2]), int(fields[3])))
                continue
            if tag not in "NRE":
                continue
            fields = line.split()
            if fields[1] == "1":
                key = key_of(tag, int(fields[7] if tag == "E" else fields[5]))
                gain = (int(fields[6]), int(fields[7])) if tag == "N" and len(fields) >= 8 \
                    else None
                current[tag] = [key, np.full(len(cp), np.nan + 0j), np.full(len(cp), np.nan + 0j),
                                np.zeros(len(cp)), 0, gain]
            record = current[tag]
            if record is None:
                continue
            record[4] += 1
            column = order.get(int(fields[2]))
            if column is not None:
                record[1][column] = complex(int(fields[3]), int(fields[4]))
                if tag == "E":
                    record[2][column] = complex(int(fields[5]), int(fields[6]))
                    record[3][column] = int(fields[8])
            if record[4] == carriers:
                streams[tag][record[0]] = record
                current[tag] = None
    return windows, streams


def ramp_of(bins, rotated, cp, mode):
    """Window shift W that turns the bins into the rotated cells over the
    pilots, R = N·exp(j(2π(k − kc)·W/Nu − c_s)), c_s being common. The
    continual pilots lie on every third carrier, so W is found modulo Nu/3,
    which turns each of them alike."""
    signed = np.asarray(cp) - (K[mode] - 1) // 2
    shifts = np.arange(-NU[mode] // 2, NU[mode] // 2)
    turns = np.exp(-2j * np.pi * np.outer(shifts, signed) / NU[mode])
    return int(shifts[np.argmax(np.abs(turns @ (rotated * np.conj(bins))))])


def model_pilots(samples, sidecar, starts, cp):
    """The model's pilots at the block's windows, each symbol turned back to
    its nominal frame, after the carrier offset of the whole capture."""
    from . import rx
    config = rx.config_from_sidecar(sidecar)
    receiver = rx.make_receiver(sidecar)
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    lead = sidecar.get("lead_samples", 0) or 0
    baseband = rx.if_to_baseband(samples, config.bandwidth)
    coarse, fractional, _ = rx.coarse_timing(baseband, nu, ng)
    ramp = np.arange(baseband.size) / nu
    baseband = baseband * np.exp(-2j * np.pi * fractional * ramp)
    full, _, _ = receiver.spectra(baseband, coarse)
    shift = receiver.integer_offset(full)
    baseband = baseband * np.exp(-2j * np.pi * shift * ramp)
    for _ in range(2):
        _, carriers, _ = receiver.spectra(baseband, coarse)
        baseband = baseband * np.exp(-2j * np.pi * receiver.residual_offset(carriers) * ramp)

    given = np.array(sorted(starts))
    symbols = np.arange(given[0], given[-1] + 1)
    nominal = lead + symbols * period + ng
    offsets = np.array([starts[s] for s in given]) - (lead + given * period + ng)
    moved = offsets[np.searchsorted(given, symbols)]
    keep = (nominal + moved >= 0) & (nominal + moved + nu <= baseband.size)
    symbols, nominal, moved = symbols[keep], nominal[keep], moved[keep]
    bins = (np.asarray(cp) - receiver.kc) % nu
    index = (nominal + moved)[:, None] + np.arange(nu)[None, :]
    pilots = np.fft.fft(baseband[index], axis=1)[:, bins] / np.sqrt(nu)
    pilots *= np.exp(-2j * np.pi * (np.asarray(cp) - receiver.kc)[None, :] * moved[:, None] / nu)
    return dict(zip(symbols.tolist(), pilots)), nominal, symbols, baseband


def fitted_gains(paths, baseband, nominal, mode, sent):
    """Path gains fitted to the model's cells by least squares on the known
    cells of each symbol, to confirm the regenerated channel."""
    nu = NU[mode]
    signed = np.arange(K[mode]) - (K[mode] - 1) // 2
    steer = np.exp(-2j * np.pi * np.outer(signed, paths.delays) / nu)
    fitted = []
    for row, start in enumerate(nominal):
        cells = np.fft.fft(baseband[start:start + nu])[carrier_bins(mode)] / np.sqrt(nu)
        design = steer * sent[row][:, None]
        fitted.append(np.linalg.lstsq(design, cells, rcond=None)[0])
    return np.array(fitted).T


def tuner_steps(path):
    """Tuner words with the samples converted before each, from the record."""
    steps = []
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 3 and fields[0] == "gain" and fields[2].isdigit():
                    steps.append((int(fields[1]), int(fields[2])))
    return steps


def read_log(path):
    """DOPPLER readings and lock-state changes printed by the test, the
    readings of a test that follows the class included."""
    readings, states = [], []
    if not os.path.isfile(path):
        return readings, states
    with open(path) as handle:
        for line in handle:
            found = re.search(r"doppler_readout (\d+) \(([\d.]+) Hz\) at symbol ([\d.]+)", line)
            if found:
                readings.append((int(found.group(1)), float(found.group(3))))
            found = re.search(r"firmware: DOPPLER.spread (\d+), .* from symbol ([\d.]+)", line)
            if found:
                readings.append((int(found.group(1)), float(found.group(2))))
            found = re.search(r"lock state (\w+) at symbol ([\d.]+)", line)
            if found:
                states.append((found.group(1), float(found.group(2))))
    return readings, states


def capture_report(outdir, hertz, delays=(0, 250), seed=RAYLEIGH_SEED):
    """Pilots of every carrier pass of one capture from four sources: the
    regenerated channel, the model at the block's windows, and the block's
    own pilots and channel estimates."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                    "tb"))
    import fading_check
    from . import rx, tx

    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    mode = config.mode
    receiver = rx.make_receiver(sidecar)
    cp = np.asarray(receiver.cp)
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    lead = sidecar.get("lead_samples", 0) or 0
    steps = tuner_steps(os.path.join(outdir, "fading.txt"))
    if not steps:
        raise RuntimeError("fading.txt holds no tuner word")

    # Block windows in the model's baseband
    windows, streams = read_dump(os.path.join(outdir, "boundary.txt"), cp, K[mode])
    whole = [(key, np.array(w)) if len(w) == nu else (key, None) for key, w in windows]
    baseband = rx.if_to_baseband(samples, config.bandwidth)
    starts, symbol_of = fading_check.window_starts(baseband, whole, period, ng, lead)
    if len(starts) < 8:
        raise RuntimeError(f"{len(starts)} block windows located in the capture")
    symbol_of_key = {whole[order][0]: symbol for order, symbol in symbol_of.items()}

    # Model pilots, tuner undone, and the regenerated channel
    model, nominal, symbols, clean = model_pilots(fading_check.undo_tuner(samples, steps),
                                                  sidecar, starts, cp)
    paths = RayleighPaths(seed, delays, [hertz] * len(delays))
    gains = paths.window_gains(nominal, nu)
    truth = dict(zip(symbols.tolist(), paths.response(gains, cp, mode)))

    # The ratio of the two paths is compared with a fit to the capture,
    # because the tuner and the carrier correction scale and turn both alike
    built = tx.build_cells(config, int(symbols[-1]) + 1)["cells"][symbols]
    picked = slice(0, len(symbols), max(1, len(symbols) // 40))
    fitted = fitted_gains(paths, clean, nominal[picked], mode, built[picked])
    expected = gains[1:, picked] / gains[:1, picked]
    mismatch = float(np.median(np.abs(fitted[1:] / fitted[:1] - expected) / np.abs(expected)))

    # Passes in arrival order
    keys = sorted(k for k in streams["N"] if k in symbol_of_key and symbol_of_key[k] in model)
    signed = cp - receiver.kc
    rows = {name: [] for name in SOURCES}
    passes = []
    for key in keys:
        symbol = symbol_of_key[key]
        bins = streams["N"][key][1]
        shift = ramp_of(bins, streams["R"][key][1], cp, mode) if key in streams["R"] else 0
        estimate = streams["E"].get(key)
        passes.append((key[0], key[1], symbol, starts.get(symbol, nominal[0])))
        rows["true channel"].append(truth[symbol])
        rows["model pilots"].append(model[symbol])
        rows["block pilots"].append(bins * np.exp(2j * np.pi * signed * shift / nu))
        rows["block estimates"].append(estimate[2] if estimate is not None
                                       else np.full(len(cp), np.nan + 0j))
    rows = {name: np.array(values) for name, values in rows.items()}

    # Gain of the block's pilots over the model's, and each applied to the other
    gain = np.sqrt(np.sum(np.abs(rows["block pilots"]) ** 2, axis=1)
                   / np.sum(np.abs(rows["model pilots"]) ** 2, axis=1))
    rows["block pilots, gain undone"] = rows["block pilots"] / gain[:, None]
    rows["model pilots, block gain"] = rows["model pilots"] * gain[:, None]

    # Block pilots with the described steps taken out as the readout does,
    # the running product taken over every bin pass of the dump
    described = sorted(streams["N"])
    fields = [streams["N"][key][5] for key in described]
    if fields and all(field is not None for field in fields):
        running = gain_factors([f[0] for f in fields], [f[1] for f in fields])
        factor_of = dict(zip(described, running))
        rows[STEPS_OUT] = rows["block pilots"] * np.array([factor_of[k] for k in keys])[:, None]
    passes = np.array(passes)
    taken = np.concatenate([[False], (np.diff(passes[:, 0]) == 0) & (np.diff(passes[:, 1]) == 1)])
    return {"passes": passes, "taken": taken, "rows": rows, "gain": gain, "mode": mode,
            "period": period, "located": len(starts), "path_mismatch": mismatch}


def loop_starts(passes, states, period):
    """Index of the first adding pass after each integer word. An error is
    taken from a pass whose previous window started after the word was
    sent, and a pass adds when its previous pass was taken too."""
    firsts = []
    for (before, _), (state, time) in zip(states, states[1:]):
        if before != "INT_SEARCH" or state != "LOOP":
            continue
        after = np.flatnonzero(passes[:, 3] >= time * period)
        if after.size:
            firsts.append(int(after[0]) + 2)
    return firsts


def block_table(report, firsts, avg_log2):
    """Readout of every source over the same blocks, each block as its last
    pass and the spread of each source."""
    passes, taken = report["passes"], report["taken"]
    bounds = list(firsts) + [len(passes)]
    table = []
    for first, end in zip(bounds, bounds[1:]):
        columns = {}
        for name, pilots in report["rows"].items():
            # A pass missing from a stream adds nothing but still counts
            columns[name] = readouts(np.nan_to_num(pilots[:end]), taken[:end], avg_log2, first)
        count = min(len(blocks) for blocks in columns.values())
        for index in range(count):
            last = columns["block pilots"][index][0]
            table.append((last, {name: blocks[index][1] for name, blocks in columns.items()}))
    return table


# -----------------------------------------------------------------------------
# Figures of the specification
# -----------------------------------------------------------------------------
def level_steps(pilots, period, block=16384, spacing=8, resolution_db=1 / 16):
    """Gain of a front end that holds the level of the signal: the inverse
    RMS of the last block of samples, taken in steps of 1/16 dB at most
    every 8 windows. It stands for the level loop, not for its exact law."""
    power = np.mean(np.abs(pilots) ** 2, axis=1)
    span = max(1, int(np.ceil(block / period)))
    gain = np.ones(len(power))
    level_db = 0.0
    for symbol in range(span, len(power)):
        if symbol % spacing == 0:
            wanted = -10 * np.log10(np.mean(power[symbol - span:symbol]))
            level_db = np.round(wanted / resolution_db) * resolution_db
        gain[symbol] = 10 ** (level_db / 20)
    return gain


def spec_figures(level=False, avg_log2=8):
    """The loop model's channels of the readout table through this reference,
    and with level steps on the pilots when asked."""
    from . import doppler_loop
    print(f"Readout of the loop model's channels over 2^{avg_log2} passes, mean, 5 % and 95 %"
          " points, and the blocks within the limit of a reading (below 576 when static)")
    cases = (("2k", 0.0, 15.0), ("2k", 45.0, 30.0), ("2k", 100.0, 30.0), ("2k", 180.0, 30.0),
             ("8k", 45.0, 30.0))
    results = {}
    for mode, hertz, cn_db in cases:
        channel = doppler_loop.Channel(mode, 0.25, hertz, cn_db, (0, 250), 2100, 16, 2)
        for variant in ("", "level steps", "steps out") if level else ("",):
            spreads = []
            for draw in range(channel.draws):
                pilots = channel.y[draw]
                factors = None
                if variant:
                    gain = level_steps(pilots, channel.period)
                    pilots = pilots * gain[:, None]
                if variant == "steps out":
                    # Descriptor fields of each step, in the unit of gain_inverse
                    moved = np.concatenate([[False], gain[1:] != gain[:-1]])
                    inverses = np.concatenate([[0], np.round(GAIN_UNIT * gain[:-1] / gain[1:])])
                    factors = gain_factors(moved, inverses)
                spreads += [spread for _, spread, _ in readouts(pilots, np.ones(len(pilots)),
                                                                avg_log2, factors=factors)]
            low, high = np.percentile(spreads, (5, 95))
            true = spread_of_hertz(mode, hertz)
            if hertz:
                inside = np.abs(np.array(spreads) - true) <= spread_of_hertz(mode,
                                                                          reading_limit(hertz))
            else:
                inside = np.array(spreads) < MODERATE_ENTER
            if not variant:
                results[(mode, hertz)] = (low, high)
            print(f"  {mode} {hertz:5.0f} Hz {cn_db:4.0f} dB {variant:11s}"
                  f" true {true:6.0f}  mean {np.mean(spreads):6.0f}  5% {low:6.0f}  95% {high:6.0f}"
                  f"  within the limit {100 * np.mean(inside):3.0f} %")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", nargs="?", help="output folder of a readout test")
    parser.add_argument("--hertz", type=float, default=45.0, help="Doppler of the paths")
    parser.add_argument("--delays", default="0,250", help="delays of the paths, samples")
    parser.add_argument("--avg-log2", type=int, default=8)
    parser.add_argument("--first", type=int, default=None,
                        help="symbol of the first adding pass, instead of the lock states")
    parser.add_argument("--spec", action="store_true", help="figures of the readout table")
    parser.add_argument("--level", action="store_true",
                        help="the same with level steps, and with the steps taken out")
    args = parser.parse_args()
    if args.spec or args.level:
        spec_figures(args.level, args.avg_log2)
    if args.outdir is None:
        return 0

    report = capture_report(args.outdir, args.hertz,
                            tuple(int(x) for x in args.delays.split(",")))
    mode, passes = report["mode"], report["passes"]
    readings, states = read_log(os.path.join(args.outdir, "run.log"))
    if args.first is not None:
        firsts = [int(np.flatnonzero(passes[:, 2] >= args.first)[0])]
    else:
        firsts = loop_starts(passes, states, report["period"])
    if not firsts:
        raise RuntimeError("no integer word found in the lock states of run.log")
    gain_db = 20 * np.log10(report["gain"] / np.median(report["gain"]))
    print(f"{report['located']} windows located, {len(passes)} passes, "
          f"{passes[-1, 0] - passes[0, 0]} flushes, regenerated path ratio off the capture by "
          f"{100 * report['path_mismatch']:.2f} % (median)")
    level = np.sqrt(np.mean(np.abs(report["rows"]["model pilots"]) ** 2, axis=1))
    following = np.corrcoef(gain_db, np.log10(level))[0, 1]
    print(f"block gain over the model {gain_db.min():+.1f} to {gain_db.max():+.1f} dB about its "
          f"median, {np.std(gain_db):.1f} dB rms, correlation with the pilot level in dB "
          f"{following:+.2f}")
    print(f"first adding passes at symbols {[int(passes[f, 2]) for f in firsts]}")

    table = block_table(report, firsts, args.avg_log2)
    names = list(report["rows"])
    print("block to   " + "  ".join(f"{name:>26s}" for name in names) + "  register")
    compared, departures = 0, []
    for last, spreads in table:
        done = (passes[last, 3] + NU[mode]) / report["period"]
        seen = [(spread, time) for spread, time in readings
                if done <= time < done + (1 << args.avg_log2)]
        cells = "  ".join(f"{spreads[name]:8.0f} ({hertz_of_spread(mode, spreads[name]):5.1f} Hz)"
                          .rjust(26) for name in names)
        text = ", ".join(f"{spread} at {time}" for spread, time in seen)
        print(f"{int(passes[last, 2]):8d}   {cells}  {text or '-'}")

        # Register against the reference on the block's own pilots, with the
        # described steps taken out where the dump carries them
        expected = spreads.get(STEPS_OUT, spreads["block pilots"])
        for spread, time in seen:
            compared += 1
            if abs(spread - expected) > ACCURACY_SHARE * expected + ACCURACY_LSB:
                departures.append(f"register {spread} at symbol {time}, reference {expected:.0f}")
    for text in departures:
        print(f"FAIL {text}")
    if not compared:
        print("FAIL no register reading falls on a block of the reference")
        return 1
    print(f"{compared - len(departures)} of {compared} readings within 1 % plus 32 LSB of the "
          f"reference on the block's pilots")
    return 1 if departures else 0


if __name__ == "__main__":
    sys.exit(main())
