# =============================================================================
# rx.py : floating-point OFDM receiver
# =============================================================================

import json
import os
import sys

if __name__ == "__main__" and not __package__:
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    import model  # noqa: F401
    __package__ = "model"

import numpy as np
from scipy import signal
from scipy.special import ndtr

from .common import (ASK_NORM, BITS_PER_CELL, BLOCK_CELLS, CELL_UNIT, CSI_UNIT, K, NU,
                     PILOT_BOOST, SOFT_MAX, SYMBOLS_PER_FRAME, adc_over_baseband)
from .outer import decode_stream, rs_decode  # noqa: F401
from .tables import cell_types
from .tx import TxConfig, build_cells, carrier_bins, pilot_reference, resampling_filter
from .viterbi import PREDECESSOR, SIGN, STATES, depuncture, viterbi_decode  # noqa: F401

LEADING_EDGE_FRACTION = 0.9
EXTENT_LEVEL_DB = 15.0
INTEGER_SEARCH = 8
FINE_TIMING_PASSES = 3
TRACK_TAPS = 16
LOOP_KP = 0.5
LOOP_KI = 0.05
TIMING_KP = 0.1

# Frequency interpolator of the channel estimator datasheet
INTERP_TAPS = 16
INTERP_GRID = 3
INTERP_POSITIONS = INTERP_GRID * (INTERP_TAPS - 1) + 1
INTERP_SETS = 4
INTERP_SET_WORDS = 512
INTERP_FRAC_BITS = 13
INTERP_THRESHOLDS = (32, 64, 256)

# Segmented Viterbi of the fading decode
VITERBI_SEGMENT = 2048
VITERBI_OVERLAP = 256
VITERBI_GROUP = 1024


def sinc_interpolate(samples, times, half=TRACK_TAPS):
    # Kaiser-windowed sinc at fractional sample times
    base = np.floor(times).astype(np.int64)
    offsets = np.arange(-half + 1, half + 1)
    taps = base[:, None] + offsets[None, :]
    distance = times[:, None] - taps
    shape = np.sqrt(np.clip(1.0 - (distance / half) ** 2, 0.0, None))
    kernel = np.sinc(distance) * np.i0(8.0 * shape) / np.i0(8.0)
    valid = (taps >= 0) & (taps < samples.size)
    values = np.where(valid, samples[np.clip(taps, 0, samples.size - 1)], 0.0)
    return np.sum(values * kernel, axis=1)


# -----------------------------------------------------------------------------
# Soft metrics
# -----------------------------------------------------------------------------
def soft_metrics(z, csi, constellation, unit=CELL_UNIT, exact=False):
    # z in units where `unit` is a unit cell, csi with 64 at the running mean.
    # Returns integers in -15..+15, one column per cell bit y0..y(v-1), or
    # with exact the values before rounding and saturation.
    z = np.atleast_1d(np.asarray(z, dtype=np.complex128)) / unit
    csi = np.broadcast_to(np.asarray(csi, dtype=np.float64), z.shape)
    width = BITS_PER_CELL[constellation]
    levels = width // 2
    scale = np.sqrt(ASK_NORM[constellation])
    out = np.zeros(z.shape + (width,), dtype=np.float64 if exact else np.int64)
    for axis, component in enumerate((z.real, z.imag)):
        metric = component * scale
        for m in range(levels - 1, -1, -1):
            value = 4.0 * metric * csi / CSI_UNIT
            if not exact:
                value = np.clip(np.floor(value + 0.5), -SOFT_MAX, SOFT_MAX)
            out[..., axis + 2 * (levels - 1 - m)] = value
            metric = 2.0 ** m - np.abs(metric)
    return out


# -----------------------------------------------------------------------------
# Capture files
# -----------------------------------------------------------------------------
def read_capture(bin_path, json_path=None):
    json_path = json_path or os.path.splitext(bin_path)[0] + ".json"
    samples = np.fromfile(bin_path, dtype="<i2").astype(np.float64)
    with open(json_path) as handle:
        sidecar = json.load(handle)
    tables_dir = sidecar.get("tables_dir", "")
    if not os.path.isabs(tables_dir):
        repository = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
        for base in (os.path.dirname(os.path.abspath(json_path)), os.getcwd(), repository):
            if os.path.isfile(os.path.join(base, tables_dir, "seeds.hex")):
                sidecar["tables_dir"] = os.path.join(base, tables_dir)
                break
    return samples, sidecar


def config_from_sidecar(sidecar):
    known = ("mode", "guard", "bandwidth", "constellation", "rate", "tables_dir",
             "payload_seed", "pilot_seed", "dispersal_seed", "tps_sync", "tps_first_frame")
    arguments = {key: sidecar[key] for key in known if sidecar.get(key) is not None}
    return TxConfig(**arguments)


# -----------------------------------------------------------------------------
# Front end
# -----------------------------------------------------------------------------
def if_to_baseband(samples, bandwidth):
    samples = np.asarray(samples, dtype=np.float64)
    samples = samples - samples.mean()
    mixed = samples * np.exp(-0.5j * np.pi * np.arange(samples.size))
    ratio = adc_over_baseband(bandwidth)
    up, down = ratio.denominator, ratio.numerator
    fir = resampling_filter(up, down)
    return 2.0 * signal.resample_poly(mixed, up, down, window=fir)


# -----------------------------------------------------------------------------
# Cyclic-prefix correlation
# -----------------------------------------------------------------------------
def cp_correlation(baseband, nu, ng):
    period = nu + ng
    lagged = baseband[:-nu] * np.conj(baseband[nu:])
    energy = 0.5 * (np.abs(baseband[:-nu]) ** 2 + np.abs(baseband[nu:]) ** 2)
    window = np.ones(ng)
    correlation = signal.fftconvolve(lagged, window, mode="valid")
    power = signal.fftconvolve(energy, window, mode="valid").real
    periods = correlation.size // period
    folded = correlation[:periods * period].reshape(periods, period).sum(axis=0)
    folded_power = power[:periods * period].reshape(periods, period).sum(axis=0)
    return folded, folded_power


def coarse_timing(baseband, nu, ng):
    # Returns the first FFT window start and the fractional offset in spacings.
    period = nu + ng
    folded, power = cp_correlation(baseband, nu, ng)
    metric = np.abs(folded) / np.maximum(power.mean(), 1e-30)
    peak = int(np.argmax(metric))

    # Leading edge of the plateau marks the first path
    edge = peak
    threshold = LEADING_EDGE_FRACTION * metric[peak]
    for back in range(1, period // 2):
        if metric[(peak - back) % period] < threshold:
            break
        edge = (peak - back) % period
    fractional = -np.angle(folded[peak]) / (2.0 * np.pi)
    return (edge + ng) % period, fractional, metric


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
# -----------------------------------------------------------------------------
# Inner deinterleaving
# -----------------------------------------------------------------------------
def deinterleave(config, soft, frame_symbol):
    # Soft values of one symbol's data cells, in carrier order, to the coded
    # bit stream of that symbol
    width = BITS_PER_CELL[config.constellation]
    hq = config.tables.hq[config.mode]
    words = np.empty_like(soft)
    if frame_symbol % 2 == 0:
        words[:] = soft[hq]
    else:
        words[hq] = soft
    blocks = words.reshape(-1, BLOCK_CELLS * width)
    coded = np.empty_like(blocks)
    coded[:, config.tables.perm[config.constellation]] = blocks
    return coded.reshape(-1)


class Receiver:
    def __init__(self, config):
        self.config = config
        self.mode = config.mode
        self.nu = config.nu
        self.ng = config.ng
        self.period = self.nu + self.ng
        self.kc = (K[self.mode] - 1) // 2
        self.prbs, self.reference = pilot_reference(config)
        self.cp = config.tables.cp[self.mode]
        self.tps = config.tables.tps[self.mode]

        # OUTER_CFG and OUTER_SYNC reset values, or the sidecar's when a test
        # programs others
        self.sync_confirm = 3
        self.sync_other = 3
        self.sync_hold = 0x80

        # Tracking loops, off for captures with no drift or sampling offset
        self.track = False
        self.loop_log = []

        # Soft metrics before the demapper's rounding and saturation, to
        # show what the 5-bit format costs
        self.exact_metrics = False

    # Spectra of every whole window from start
    def spectra(self, baseband, start):
        count = (baseband.size - start - self.nu) // self.period + 1
        positions = start + self.period * np.arange(count)
        index = positions[:, None] + np.arange(self.nu)[None, :]
        full = np.fft.fft(baseband[index], axis=1) / np.sqrt(self.nu)
        return full, full[:, carrier_bins(self.mode)], positions

    def integer_offset(self, full):
        best, best_value = 0, -1.0
        bins = carrier_bins(self.mode)[self.cp]
        for shift in range(-INTEGER_SEARCH, INTEGER_SEARCH + 1):
            values = full[:, (bins + shift) % self.nu]
            total = np.abs(np.sum(values[1:] * np.conj(values[:-1])))
            if total > best_value:
                best, best_value = shift, total
        return best

    def residual_offset(self, carriers):
        pilots = carriers[:, self.cp]
        increment = np.angle(np.sum(pilots[1:] * np.conj(pilots[:-1])))
        return increment * self.nu / (2.0 * np.pi * self.period)

    def common_phase(self, carriers):
        pilots = carriers[:, self.cp]
        increments = np.angle(np.sum(pilots[1:] * np.conj(pilots[:-1]), axis=1))
        phase = np.concatenate([[0.0], np.cumsum(increments)])
        return carriers * np.exp(-1j * phase)[:, None]

    def pilot_phase(self, carriers):
        power = np.abs(carriers) ** 2
        scores = []
        for hypothesis in range(4):
            score = 0.0
            for symbol in range(carriers.shape[0]):
                offset = 3 * ((symbol + hypothesis) % 4)
                score += power[symbol, offset::12].sum()
            scores.append(score)
        return int(np.argmax(scores))

    # Linear interpolation over Ds = 4 on every pilot-grid carrier
    def time_interpolate(self, carriers, phase):
        symbols = carriers.shape[0]
        grid = np.arange(0, K[self.mode], 3)
        estimate = np.zeros((symbols, grid.size), dtype=np.complex128)
        valid = np.zeros(symbols, dtype=bool)
        for column, carrier in enumerate(grid):
            owners = [s for s in range(symbols) if (carrier - 3 * ((s + phase) % 4)) % 12 == 0]
            values = carriers[owners, carrier] / self.reference[carrier]
            estimate[:, column] = (np.interp(np.arange(symbols), owners, values.real)
                                   + 1j * np.interp(np.arange(symbols), owners, values.imag))
        first_full = 3
        last_full = symbols - 4
        valid[first_full:last_full + 1] = True
        return grid, estimate, valid

    def delay_profile(self, grid, estimate, valid):
        spread = np.zeros((estimate.shape[0], self.nu), dtype=np.complex128)
        spread[:, grid] = estimate
        profile = np.mean(np.abs(np.fft.ifft(spread, axis=1)[valid]) ** 2, axis=0)

        # Window frame read only over Ng/2 +- Nu/6, where every path fits
        span = self.nu // 3
        taps = np.arange(self.ng // 2 - span // 2, self.ng // 2 + span // 2)
        values = profile[taps % self.nu]
        above = np.flatnonzero(values >= values.max() * 10 ** (-EXTENT_LEVEL_DB / 10))
        return int(taps[above[0]]), int(taps[above[-1]])

    def interp_taps(self):
        # Team coefficient sets as loaded into TABLE_INTERP, (set, position, tap)
        path = os.path.join(self.config.tables.directory, "interp_sets.hex")
        with open(path) as handle:
            words = np.array([int(line, 16) for line in handle
                              if line.strip() and not line.startswith("//")], dtype=np.int64)
        words = words.reshape(INTERP_SETS, INTERP_SET_WORDS)[:, :INTERP_POSITIONS * INTERP_TAPS // 2]
        halves = np.stack([words & 0xFFFF, words >> 16], axis=-1).reshape(
            INTERP_SETS, INTERP_POSITIONS, INTERP_TAPS)
        return np.where(halves >= 0x8000, halves - 0x10000, halves) / 2.0 ** INTERP_FRAC_BITS

    def frequency_interpolate(self, estimate, first, last):
        # 16 grid values per carrier, rotated so that the middle of the extent
        # lies at zero delay, with the set that the span selects
        coefficients = self.interp_taps()[interp_set(first, last)]
        centre = 0.5 * (first + last) / self.nu
        count = estimate.shape[1]
        carriers = np.arange(K[self.mode])
        start = np.clip(carriers // INTERP_GRID - 7, 0, count - INTERP_TAPS)
        window = start[:, None] + np.arange(INTERP_TAPS)[None, :]
        rotated = estimate * np.exp(2j * np.pi * INTERP_GRID * np.arange(count) * centre)
        taps = coefficients[carriers - INTERP_GRID * start]
        filtered = np.einsum("skt,kt->sk", rotated[:, window], taps)
        return filtered * np.exp(-2j * np.pi * carriers * centre)

    def run(self, samples, lead_samples=0, first_symbol=0):
        config = self.config
        baseband = if_to_baseband(samples, config.bandwidth)

        # Acquisition
        start, fractional, _ = coarse_timing(baseband, self.nu, self.ng)
        baseband = baseband * np.exp(-2j * np.pi * fractional * np.arange(baseband.size) / self.nu)
        full, _, _ = self.spectra(baseband, start)
        shift = self.integer_offset(full)
        baseband = baseband * np.exp(-2j * np.pi * shift * np.arange(baseband.size) / self.nu)

        self.acquired_offset = fractional + shift
        if self.track:
            # Loops follow drift and a sampling offset symbol by symbol
            carriers, positions = self.tracked_spectra(baseband, start)
            carriers = self.common_phase(carriers)
            phase = self.pilot_phase(carriers)
            grid, estimate, valid = self.time_interpolate(carriers, phase)
            first, last = self.delay_profile(grid, estimate, valid)
        else:
            # Residual offset from the continual-pilot rotation, because an
            # echo biases the cyclic-prefix phase enough to leave visible ICI
            for _ in range(2):
                _, carriers, _ = self.spectra(baseband, start)
                residual = self.residual_offset(carriers)
                baseband = baseband * np.exp(-2j * np.pi * residual * np.arange(baseband.size)
                                             / self.nu)
                fractional += residual

            # Fine timing from the delay profile, then the final windows
            for attempt in range(FINE_TIMING_PASSES):
                _, carriers, positions = self.spectra(baseband, start)
                carriers = self.common_phase(carriers)
                phase = self.pilot_phase(carriers)
                grid, estimate, valid = self.time_interpolate(carriers, phase)
                first, last = self.delay_profile(grid, estimate, valid)
                move = int(np.round((first + last) / 2.0 - self.ng / 2.0))
                if move == 0 or attempt == FINE_TIMING_PASSES - 1:
                    break
                start = (start + move) % self.period

        # Normalize so that a unit channel reads 1.0
        symbols = carriers.shape[0]
        frame_index = self.frame_index(positions, lead_samples, first_symbol, phase)
        types = np.array([cell_types(self.mode, s, self.cp, self.tps) for s in frame_index])
        expected = np.mean(np.where(types == 0, 1.0, np.where(types == 3, 1.0, PILOT_BOOST ** 2)))
        gain = np.sqrt(np.mean(np.abs(carriers) ** 2) / expected)
        carriers = carriers / gain
        estimate = estimate / gain

        # Channel and equalization
        channel = self.frequency_interpolate(estimate, first, last)
        magnitude = np.abs(channel)
        equalized = carriers / np.where(magnitude > 0, channel, 1.0)
        csi = np.clip(np.round(CSI_UNIT * magnitude / magnitude[valid].mean()), 0, 255)

        # Inner decoding
        serial = []
        data_cells = []
        for row in range(symbols):
            index = frame_index[row] % SYMBOLS_PER_FRAME
            data = np.flatnonzero(types[row] == 0)
            data_cells.append(data)
            soft = soft_metrics(equalized[row, data], csi[row, data], config.constellation,
                                unit=1.0, exact=self.exact_metrics)
            serial.append(deinterleave(config, soft, index))
        pairs, erasures = depuncture(np.concatenate(serial), config.rate)
        decoded = viterbi_decode(pairs, erasures, start_state=0 if frame_index[0] == 0 else None)
        packets = decode_stream(decoded, config.dispersal_seed, self.sync_confirm, self.sync_other,
                                self.sync_hold)

        # MER against the transmitted cells, weighted by |H|^2 so nulls do not dominate
        sent = build_cells(config, int(frame_index[-1]) + 1)["cells"][frame_index]
        mer_symbol = np.full(symbols, np.nan)
        mer_sums = np.zeros((symbols, 2))
        totals = np.zeros(4)
        for row in range(symbols):
            if not valid[row]:
                continue
            data = data_cells[row]
            weight = magnitude[row, data] ** 2
            error = np.abs(equalized[row, data] - sent[row, data]) ** 2
            power = np.abs(sent[row, data]) ** 2
            sums = np.array([np.sum(weight * power), np.sum(weight * error),
                             np.sum(power), np.sum(error)])
            mer_symbol[row] = 10 * np.log10(sums[0] / max(sums[1], 1e-30))
            mer_sums[row] = sums[:2]
            totals += sums

        # Readout as the equalizer forms it: decided cells, sums per CSI class
        readout_sums = np.zeros((symbols, CSI_CLASSES, 2))
        for row in range(symbols):
            if not valid[row]:
                continue
            data = data_cells[row]
            decided = decide_cells(equalized[row, data], config.constellation)
            reference = channel[row, data] * decided
            classes = csi_class(csi[row, data])
            np.add.at(readout_sums[row, :, 0], classes, np.abs(reference) ** 2)
            np.add.at(readout_sums[row, :, 1], classes, np.abs(carriers[row, data] - reference) ** 2)

        tps_bits = self.tps_bits(carriers)
        return {
            "packets": packets,
            "decoded_bits": decoded,
            "mer_db": 10 * np.log10(totals[0] / max(totals[1], 1e-30)),
            "mer_unweighted_db": 10 * np.log10(totals[2] / max(totals[3], 1e-30)),
            "mer_symbol_db": mer_symbol,
            "mer_sums": mer_sums,
            "readout_sums": readout_sums,
            "data_cells": np.array([cells.size for cells in data_cells]),
            "frame_index": frame_index,
            "window_start": int(start),
            "fractional_offset": float(fractional),
            "integer_offset": int(shift),
            "pilot_phase": int(phase),
            "extent": (first, last),
            "valid": valid,
            "carriers": carriers * CELL_UNIT,
            "channel": channel * CELL_UNIT,
            "equalized": equalized,
            "csi": csi,
            "tps_bits": tps_bits,
            "tps_frame_starts": self.tps_frame_starts(tps_bits),
        }

    # -------------------------------------------------------------------------
    # Tracking loops
    # -------------------------------------------------------------------------
    # Window start T and sample step r follow the sampling loop, the NCO
    # frequency f (spacings) the carrier loop, and the timing loop pulls the
    # window back by the pilot phase slope against the first tracked symbol.
    # The errors come from the continual-pilot rotation between symbols:
    # a common term 2*pi*e_f*P/Nu and a slope 2*pi*k*e_t/Nu over the signed
    # carrier index k, e_t being the window slip in samples per symbol.
    def tracked_spectra(self, baseband, start):
        bins = carrier_bins(self.mode)
        index = np.arange(K[self.mode]) - self.kc
        pilots = self.cp
        weights = None
        position = float(start)
        step = 1.0
        frequency = 0.0
        frequency_integral = 0.0
        step_integral = 0.0
        phase = 0.0
        previous = None
        reference = None
        rows, starts = [], []
        while position + self.nu * step + TRACK_TAPS < baseband.size:
            times = position + step * np.arange(self.nu)
            window = sinc_interpolate(baseband, times)
            window *= np.exp(-1j * (phase + 2.0 * np.pi * frequency * (times - position) / self.nu))
            carriers = (np.fft.fft(window) / np.sqrt(self.nu))[bins]
            rows.append(carriers)
            starts.append(position)

            error_frequency = error_timing = drift = 0.0
            if previous is not None:
                product = carriers[pilots] * np.conj(previous[pilots])
                common = np.angle(np.sum(product))
                residual = np.angle(product * np.exp(-1j * common))
                weights = np.abs(product)
                error_timing = (np.sum(weights * index[pilots] * residual)
                                / np.sum(weights * index[pilots] ** 2) * self.nu / (2.0 * np.pi))
                error_frequency = common * self.nu / (2.0 * np.pi * self.period * step)
                if reference is None:
                    reference = carriers[pilots]
                else:
                    slope_product = carriers[pilots] * np.conj(reference)
                    slope_common = np.angle(np.sum(slope_product))
                    slope = np.angle(slope_product * np.exp(-1j * slope_common))
                    drift = (np.sum(weights * index[pilots] * slope)
                             / np.sum(weights * index[pilots] ** 2) * self.nu / (2.0 * np.pi))

            # PI loops, then the next window
            frequency_integral += LOOP_KI * error_frequency
            frequency += LOOP_KP * error_frequency + frequency_integral
            step_integral += LOOP_KI * error_timing / self.period
            step -= LOOP_KP * error_timing / self.period + step_integral
            self.loop_log.append((position, frequency, step, error_frequency, error_timing, drift))
            next_position = position + self.period * step - TIMING_KP * drift
            phase += 2.0 * np.pi * frequency * (next_position - position) / self.nu
            position = next_position
            previous = carriers
        return np.array(rows), np.array(starts)

    def frame_index(self, positions, lead_samples, first_symbol, phase):
        absolute = np.round((positions - self.ng - lead_samples) / self.period).astype(int)
        index = absolute + first_symbol
        if (index[0] - phase) % 4:
            raise RuntimeError(f"pilot phase {phase} disagrees with symbol index {index[0]}")
        return index

    def tps_bits(self, carriers):
        # Bit i is the differential decision of row i + 1 against row i
        cells = carriers[:, self.tps]
        soft = np.sum(np.real(cells[1:] * np.conj(cells[:-1])), axis=1)
        return (soft < 0).astype(np.uint8)

    def tps_frame_starts(self, bits):
        # Rows holding frame index 0, found from the sync word or its inverse
        word = np.array([(self.config.tps_sync >> (15 - i)) & 1 for i in range(16)], dtype=np.uint8)
        starts = []
        for row in range(bits.size - 15):
            window = bits[row:row + 16]
            if np.array_equal(window, word) or np.array_equal(window, 1 - word):
                starts.append(row)
        return starts


# -----------------------------------------------------------------------------
# Decode at given windows
# -----------------------------------------------------------------------------
def viterbi_segments(pairs, erasures):
    """Viterbi decoding of a long stream in segments run side by side, each
    started from every state VITERBI_OVERLAP steps before it and traced back
    from the best state as many steps after it, so that a segment's bits
    equal those of one pass over the stream except near an ambiguous end."""
    pairs = np.where(np.asarray(erasures, dtype=bool), 0.0, np.asarray(pairs, dtype=np.float64))
    steps = pairs.shape[0]
    count = -(-steps // VITERBI_SEGMENT)
    length = VITERBI_SEGMENT + 2 * VITERBI_OVERLAP
    padded = np.zeros((count * VITERBI_SEGMENT + 2 * VITERBI_OVERLAP, 2))
    padded[VITERBI_OVERLAP:VITERBI_OVERLAP + steps] = pairs
    decoded = np.zeros(count * VITERBI_SEGMENT, dtype=np.uint8)
    source0, source1 = PREDECESSOR[:, 0], PREDECESSOR[:, 1]

    for group in range(0, count, VITERBI_GROUP):
        segments = np.arange(group, min(group + VITERBI_GROUP, count))
        index = segments[:, None] * VITERBI_SEGMENT + np.arange(length)[None, :]
        block = padded[index]
        metric = np.zeros((segments.size, STATES))
        decisions = np.zeros((length, segments.size, STATES), dtype=np.uint8)
        for step in range(length):
            x, y = block[:, step, 0, None], block[:, step, 1, None]
            candidate0 = metric[:, source0] + x * SIGN[0, :, 0] + y * SIGN[1, :, 0]
            candidate1 = metric[:, source1] + x * SIGN[0, :, 1] + y * SIGN[1, :, 1]
            choose = candidate1 > candidate0
            metric = np.where(choose, candidate1, candidate0)
            metric -= metric.max(axis=1, keepdims=True)
            decisions[step] = choose

        rows = np.arange(segments.size)
        state = np.argmax(metric, axis=1)
        bits = np.zeros((segments.size, length), dtype=np.uint8)
        for step in range(length - 1, -1, -1):
            bits[:, step] = state >> 5
            state = ((state & 31) << 1) | decisions[step, rows, state]
        kept = bits[:, VITERBI_OVERLAP:VITERBI_OVERLAP + VITERBI_SEGMENT]
        decoded[segments[0] * VITERBI_SEGMENT:(segments[-1] + 1) * VITERBI_SEGMENT] = kept.reshape(-1)
    return decoded[:steps]


def decode_at_windows(receiver, samples, starts, lead_samples=0):
    """Decodes the capture with the model's own estimator at the FFT window
    starts given per transmitted symbol (baseband samples). Symbols with no
    start take the offset of the nearest given one. Each symbol is turned
    back to the frame of its nominal window, the one starting at the end of
    its guard, so that a window move does not enter time interpolation."""
    config = receiver.config
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    baseband = if_to_baseband(samples, config.bandwidth)

    # Carrier offset from the cyclic prefix and the continual pilots
    coarse, fractional, _ = coarse_timing(baseband, nu, ng)
    ramp = np.arange(baseband.size) / nu
    baseband = baseband * np.exp(-2j * np.pi * fractional * ramp)
    full, _, _ = receiver.spectra(baseband, coarse)
    shift = receiver.integer_offset(full)
    baseband = baseband * np.exp(-2j * np.pi * shift * ramp)
    for _ in range(2):
        _, carriers, _ = receiver.spectra(baseband, coarse)
        residual = receiver.residual_offset(carriers)
        baseband = baseband * np.exp(-2j * np.pi * residual * ramp)
        fractional += residual

    # Windows of every symbol between the first and last given one, a gap
    # taking the offset of the next given window
    given = np.array(sorted(starts))
    symbols = np.arange(given[0], given[-1] + 1)
    nominal = lead_samples + symbols * period + ng
    offsets = np.array([starts[s] for s in given]) - (lead_samples + given * period + ng)
    moved = offsets[np.searchsorted(given, symbols)]
    keep = (nominal + moved >= 0) & (nominal + moved + nu <= baseband.size)
    symbols, nominal, moved = symbols[keep], nominal[keep], moved[keep]
    index = (nominal + moved)[:, None] + np.arange(nu)[None, :]
    frequency = np.arange(K[receiver.mode]) - receiver.kc
    carriers = np.fft.fft(baseband[index], axis=1)[:, carrier_bins(receiver.mode)] / np.sqrt(nu)
    carriers *= np.exp(-2j * np.pi * frequency[None, :] * moved[:, None] / nu)

    # Level so that a unit channel reads 1.0
    types = np.array([cell_types(receiver.mode, s, receiver.cp, receiver.tps) for s in symbols])
    expected = np.mean(np.where(types == 0, 1.0, np.where(types == 3, 1.0, PILOT_BOOST ** 2)))
    carriers = carriers / np.sqrt(np.mean(np.abs(carriers) ** 2) / expected)

    # Time interpolation over Ds = 4 from the transmitter's pilot phase
    grid = np.arange(0, K[receiver.mode], 3)
    estimate = np.zeros((symbols.size, grid.size), dtype=np.complex128)
    for column, carrier in enumerate(grid):
        owners = np.flatnonzero((carrier - 3 * (symbols % 4)) % 12 == 0)
        values = carriers[owners, carrier] / receiver.reference[carrier]
        estimate[:, column] = (np.interp(np.arange(symbols.size), owners, values.real)
                               + 1j * np.interp(np.arange(symbols.size), owners, values.imag))
    valid = np.zeros(symbols.size, dtype=bool)
    valid[3:symbols.size - 3] = True

    # Extent from the mean delay profile, then frequency interpolation. The
    # profile is taken over the grid, whose delays repeat every Nu/3 samples,
    # so it is read over Ng/2 +- Nu/6 of the nominal frame, where every path
    # fits
    size = nu // 2
    profile = np.mean(np.abs(np.fft.ifft(estimate[valid], size, axis=1)) ** 2, axis=0)
    scale = nu / (INTERP_GRID * size)
    delays = np.arange(int(np.ceil((ng / 2 - nu / 6) / scale)), int((ng / 2 + nu / 6) / scale))
    values = profile[delays % size]
    above = delays[values >= values.max() * 10 ** (-EXTENT_LEVEL_DB / 10)]
    first, last = int(np.floor(above[0] * scale)), int(np.ceil(above[-1] * scale))
    channel = receiver.frequency_interpolate(estimate, first, last)
    magnitude = np.abs(channel)
    equalized = carriers / np.where(magnitude > 0, channel, 1.0)
    csi = np.clip(np.round(CSI_UNIT * magnitude / magnitude[valid].mean()), 0, 255)

    # Inner decoding of the valid symbols
    rows = np.flatnonzero(valid)
    serial = []
    for row in rows:
        data = types[row] == 0
        soft = soft_metrics(equalized[row, data], csi[row, data], config.constellation,
                            unit=1.0, exact=receiver.exact_metrics)
        serial.append(deinterleave(config, soft, symbols[row] % SYMBOLS_PER_FRAME))
    pairs, erasures = depuncture(np.concatenate(serial), config.rate)
    decoded = viterbi_segments(pairs, erasures)
    packets = decode_stream(decoded, config.dispersal_seed, receiver.sync_confirm,
                            receiver.sync_other, receiver.sync_hold)

    # Equalized error against the transmitted cells, |H|^2 weighted
    sent = build_cells(config, int(symbols[-1]) + 1)["cells"][symbols]
    mer_symbol = np.full(symbols.size, np.nan)
    for row in rows:
        data = types[row] == 0
        weight = magnitude[row, data] ** 2
        error = np.sum(weight * np.abs(equalized[row, data] - sent[row, data]) ** 2)
        mer_symbol[row] = 10 * np.log10(np.sum(weight * np.abs(sent[row, data]) ** 2)
                                        / max(error, 1e-30))
    return {
        "packets": packets,
        "decoded_bits": decoded,
        "first_bit": int(symbols[rows[0]]) * config.info_bits_per_symbol,
        "symbols": symbols,
        "moved": moved,
        "valid": valid,
        "mer_symbol_db": mer_symbol,
        "extent": (first, last),
        "interp_set": interp_set(first, last),
        "carrier_offset": float(fractional + shift),
        "channel": channel,
        "equalized": equalized,
    }


def tps_frames(result, config):
    # The 68 bits of each whole frame, s0 as 0, with the frame number read
    # through the layout
    from .tx import tps_field, tps_syndrome
    bits = result["tps_bits"]
    layout = config.tables.tps_layout
    frames = []
    for row in result["tps_frame_starts"]:
        if row + 67 > bits.size:
            break
        frame = np.zeros(68, dtype=np.uint8)
        frame[1:68] = bits[row:row + 67]
        frames.append({"row": row, "bits": frame,
                       "number": tps_field(frame, layout, "frame_number"),
                       "syndrome": tps_syndrome(frame, layout["generator"])})
    return frames


def post_viterbi_ber(result, config, guard_bits=128):
    # Decoded bits against the transmitted ones, skipping the unterminated tail
    decoded = result["decoded_bits"]
    offset = int(result["frame_index"][0]) * config.info_bits_per_symbol
    symbols = int(result["frame_index"][-1]) + 1
    sent = build_cells(config, symbols)["bits"][offset:offset + decoded.size]
    count = min(sent.size, decoded.size) - guard_bits
    errors = int(np.count_nonzero(decoded[:count] != sent[:count]))
    return errors / count, errors, count


# -----------------------------------------------------------------------------
# Readout of the equalizer: decisions and CSI classes
# -----------------------------------------------------------------------------
CSI_CLASS_EDGES = (6, 8, 10, 12, 15, 19, 23, 29, 36, 46, 58, 72, 91)
CSI_CLASSES = len(CSI_CLASS_EDGES) + 1
GAIN_BIN_DB = 1.0 / 16.0
GAIN_BINS = 512


def axis_levels(constellation):
    side = 2 ** (BITS_PER_CELL[constellation] // 2)
    return (2 * np.arange(side) - (side - 1)) / np.sqrt(ASK_NORM[constellation])


def decide_cells(z, constellation):
    # Nearest point of the constellation, component by component, unit cells
    levels = axis_levels(constellation)
    parts = []
    for component in (z.real, z.imag):
        index = np.argmin(np.abs(component[:, None] - levels[None, :]), axis=1)
        parts.append(levels[index])
    return parts[0] + 1j * parts[1]


def csi_class(csi):
    return np.searchsorted(np.asarray(CSI_CLASS_EDGES), csi, side="right")


def decided_moments(constellation, sigma):
    # E[d^2] and E[(r - d)^2] on one axis for Gaussian noise of deviation sigma
    levels = axis_levels(constellation)
    edges = np.concatenate(([-np.inf], (levels[1:] + levels[:-1]) / 2, [np.inf]))
    sigma = np.asarray(sigma, dtype=np.float64)
    signal_power = np.zeros_like(sigma)
    error_power = np.zeros_like(sigma)

    def density(t):
        return np.where(np.isfinite(t), np.exp(-np.minimum(t * t, 1e4) / 2) / np.sqrt(2 * np.pi), 0.0)

    for sent in levels:
        for region, level in enumerate(levels):
            low = (edges[region] - sent) / sigma
            high = (edges[region + 1] - sent) / sigma
            mass = ndtr(high) - ndtr(low)
            first = density(low) - density(high)
            second = mass - (np.where(np.isfinite(high), np.nan_to_num(high) * density(high), 0.0)
                             - np.where(np.isfinite(low), np.nan_to_num(low) * density(low), 0.0))
            offset = sent - level
            error_power += (sigma ** 2 * second + 2 * offset * sigma * first + offset ** 2 * mass)
            signal_power += level ** 2 * mass
    return signal_power / levels.size, error_power / levels.size


_GAINS = {}


def class_gains(constellation):
    """Signal and error gains of a class against the bin of its raw MER,
    1/16 dB from 0 dB, for Gaussian noise on the decided axis."""
    if constellation not in _GAINS:
        centre = (np.arange(GAIN_BINS) + 0.5) * GAIN_BIN_DB
        low, high = np.full(GAIN_BINS, -12.0), np.full(GAIN_BINS, 3.0)
        for _ in range(70):
            middle = (low + high) / 2
            signal_power, error_power = decided_moments(constellation, np.exp(middle))
            above = 10 * np.log10(signal_power / error_power) > centre
            low, high = np.where(above, middle, low), np.where(above, high, middle)
        sigma = np.exp((low + high) / 2)
        signal_power, error_power = decided_moments(constellation, sigma)
        sent = np.mean(axis_levels(constellation) ** 2)
        _GAINS[constellation] = (sent / signal_power, sigma ** 2 / error_power)
    return _GAINS[constellation]


def class_readout(sums, constellation):
    """Corrected signal and error sums of rows of class sums (symbols,
    classes, 2), each class taken at its own raw MER."""
    total = np.sum(np.reshape(sums, (-1, CSI_CLASSES, 2)), axis=0)
    signal_gain, error_gain = class_gains(constellation)
    with np.errstate(divide="ignore", invalid="ignore"):
        raw = 10 * np.log10(total[:, 0] / total[:, 1])
    raw = np.where(total[:, 1] > 0, np.nan_to_num(raw, nan=0.0, neginf=0.0, posinf=32.0), 32.0)
    bins = np.clip(np.floor(raw / GAIN_BIN_DB).astype(int), 0, GAIN_BINS - 1)
    return np.sum(total[:, 0] * signal_gain[bins]), np.sum(total[:, 1] * error_gain[bins])


def readout_mer_db(result, rows, constellation):
    # MER_AVERAGE of the model before the estimate noise correction
    signal_sum, error_sum = class_readout(result["readout_sums"][rows], constellation)
    return 10 * np.log10(signal_sum / error_sum)


def readout_noise(result, rows, constellation):
    # NOISE_VAR of the model per data cell in units of a unit cell, before V_s
    _, error_sum = class_readout(result["readout_sums"][rows], constellation)
    return error_sum / np.sum(result["data_cells"][rows])


# -----------------------------------------------------------------------------
# MER against the true channel
# -----------------------------------------------------------------------------
def echo_shape(mode, echoes):
    # Response of a unit main path and the echoes, as (delay, gain) or as the
    # sidecar's (delay, re, im), on carriers 0 to K - 1
    frequencies = np.arange(K[mode]) - (K[mode] - 1) // 2
    response = np.ones(K[mode], dtype=np.complex128)
    for echo in echoes:
        delay, gain = echo[0], echo[1] if len(echo) == 2 else echo[1] + 1j * echo[2]
        response += gain * np.exp(-2j * np.pi * frequencies * delay / NU[mode])
    return response


def fit_channel(received, reference, mode):
    # Complex gain and delay that best place reference on the received cells.
    # Three parameters over a whole symbol take about 0.1 % of the noise.
    frequencies = np.arange(K[mode]) - (K[mode] - 1) // 2
    nu = NU[mode]
    product = received * np.conj(reference)
    pad = 16
    spectrum = np.zeros(nu * pad, dtype=np.complex128)
    np.add.at(spectrum, frequencies % (nu * pad), product)
    delay = int(np.argmax(np.abs(np.fft.fft(spectrum)))) / pad
    if delay > nu / 2:
        delay -= nu
    for step in (0.01, 0.001):
        trial = delay + np.arange(-10, 11) * step
        turns = np.exp(2j * np.pi * np.outer(trial, frequencies) / nu)
        delay = trial[int(np.argmax(np.abs(turns.conj() @ product)))]

    # Weighted phase slope for the last fraction of the grid step
    for _ in range(2):
        turned = product * np.exp(-2j * np.pi * frequencies * delay / nu)
        phase = np.angle(turned * np.conj(np.sum(turned)))
        weight = np.abs(turned)
        centred = frequencies - np.sum(weight * frequencies) / np.sum(weight)
        delay += (np.sum(weight * centred * phase) / np.sum(weight * centred ** 2)
                  * nu / (2.0 * np.pi))
    model = reference * np.exp(2j * np.pi * frequencies * delay / nu)
    gain = np.vdot(model, received) / np.vdot(model, model)
    return gain * np.exp(2j * np.pi * frequencies * delay / nu)


def true_measurement(received, sent, types, shape, mode):
    """Received cells Y against H·X, with H the echo shape after a gain and
    delay fitted to each symbol. Rows are symbols, columns carriers 0 to K - 1.
    Returns per symbol the |H|^2-weighted signal and error sums over the data
    cells, the noise and channel power per cell, and per data cell the error
    of Y/H against X, the quantity that the per-carrier MER averages."""
    rows = received.shape[0]
    sums = np.zeros((rows, 2))
    noise = np.zeros((rows, 2))
    cell_error = np.full(received.shape, np.nan)
    for row in range(rows):
        channel = shape * fit_channel(received[row], sent[row] * shape, mode)
        data = types[row] == 0
        wanted = channel[data] * sent[row, data]
        error = np.abs(received[row, data] - wanted) ** 2
        sums[row] = np.sum(np.abs(wanted) ** 2), np.sum(error)
        noise[row] = np.mean(error), np.mean(np.abs(channel) ** 2)
        cell_error[row, data] = error / np.abs(channel[data]) ** 2
    return {"sums": sums, "noise": noise, "cell_error": cell_error}


def true_mer(result, config, echoes=()):
    # True MER of the model's received cells on the valid symbols of a run
    index = result["frame_index"]
    built = build_cells(config, int(index[-1]) + 1)
    valid = np.flatnonzero(result["valid"])
    measured = true_measurement(result["carriers"][valid] / CELL_UNIT, built["cells"][index[valid]],
                                built["types"][index[valid]], echo_shape(config.mode, echoes),
                                config.mode)
    # The model's own equalized cells against the same transmitted cells
    sent = built["cells"][index[valid]]
    data = built["types"][index[valid]] == 0
    measured["readout_cell_error"] = np.where(
        data, np.abs(result["equalized"][valid] - sent) ** 2, np.nan)

    rows = result["valid"].size
    out = {"sums": np.full((rows, 2), np.nan), "noise": np.full((rows, 2), np.nan),
           "cell_error": np.full((rows, K[config.mode]), np.nan),
           "readout_cell_error": np.full((rows, K[config.mode]), np.nan)}
    for key in out:
        out[key][valid] = measured[key]
    return out


def mer_db(sums):
    # MER of summed signal and error powers, rows of (signal, error)
    total = np.sum(np.atleast_2d(sums), axis=0)
    return 10 * np.log10(total[0] / total[1])


def carrier_mer_db(cell_error):
    # Per-carrier MER as the block defines it: the data cells of each carrier
    # over the sum of their errors, in units of a unit-power cell. Carriers
    # with no data cell read NaN.
    count = np.sum(~np.isnan(cell_error), axis=0)
    total = np.nansum(cell_error, axis=0)
    with np.errstate(divide="ignore", invalid="ignore"):
        return np.where(count > 0, 10 * np.log10(count / total), np.nan)


# -----------------------------------------------------------------------------
# Estimate noise correction
# -----------------------------------------------------------------------------
# Sum of the squared time weights for a symbol 0 to 3 symbols after the pilot
# of its grid value, with the linear interpolation over Ds = 4
TIME_NOISE = np.array([1.0, 5.0 / 8.0, 0.5, 5.0 / 8.0])
PILOT_NOISE = (3.0 / 4.0) ** 2


def carrier_noise_gains(taps, mode):
    # Estimate noise over cell noise of every carrier (rows: pilot phase t)
    # for one coefficient set, taps as (position, tap)
    carriers = np.arange(K[mode])
    count = (K[mode] - 1) // INTERP_GRID + 1
    start = np.clip(carriers // INTERP_GRID - 7, 0, count - INTERP_TAPS)
    grid = start[:, None] + np.arange(INTERP_TAPS)[None, :]
    squares = taps[carriers - INTERP_GRID * start] ** 2
    return np.array([PILOT_NOISE * np.sum(squares * TIME_NOISE[(phase - grid) % 4], axis=1)
                     for phase in range(4)])


def set_noise_gain(taps, mode, continual, tps):
    # Mean over the data cells of a symbol, averaged over the four phases
    gains = carrier_noise_gains(taps, mode)
    carriers = np.arange(K[mode])
    means = []
    for phase in range(4):
        data = (carriers - 3 * phase) % 12 != 0
        data[continual] = False
        data[tps] = False
        means.append(np.mean(gains[phase, data]))
    return float(np.mean(means))


def noise_correction(gain):
    # EST_NOISE fields for a noise gain: db in 1/256 dB and scale in 2^-15
    return int(np.round(2560 * np.log10(1 + gain))), int(np.round(2 ** 15 / (1 + gain)))


def interp_set(first, last):
    # Set that the reset thresholds choose for the model's extent
    return sum(last - first > threshold for threshold in INTERP_THRESHOLDS)


def corrected_readouts(result, receiver):
    """The model's MER with the estimate noise correction of the equalizer
    datasheet added, as the registers of its set would give it: the C_s in
    dB that is added to each MER and the factor V_s of the noise variance."""
    selected = interp_set(*result["extent"])
    gain = set_noise_gain(receiver.interp_taps()[selected], receiver.mode, receiver.cp,
                          receiver.tps)
    db, scale = noise_correction(gain)
    return {"set": selected, "gain": gain, "db": db / 256.0, "scale": scale / 2.0 ** 15}


def make_receiver(sidecar):
    receiver = Receiver(config_from_sidecar(sidecar))
    receiver.sync_confirm = sidecar.get("sync_confirm", receiver.sync_confirm)
    receiver.sync_other = sidecar.get("sync_other", receiver.sync_other)
    receiver.sync_hold = sidecar.get("sync_hold", receiver.sync_hold)
    receiver.track = bool(sidecar.get("track", False))
    return receiver


def receive(bin_path, json_path=None):
    samples, sidecar = read_capture(bin_path, json_path)
    receiver = make_receiver(sidecar)
    return receiver.run(samples, sidecar.get("lead_samples", 0) or 0,
                        sidecar.get("first_symbol", 0) or 0)


def main(arguments=None):
    arguments = sys.argv[1:] if arguments is None else arguments
    if not arguments:
        print("usage: rx.py capture.bin [capture.json]")
        return 2
    result = receive(*arguments[:2])
    packets = result["packets"]
    flagged = sum(packet["error"] for packet in packets)
    print(f"packets {len(packets)} flagged {flagged} mer {result['mer_db']:.2f} dB "
          f"window {result['window_start']} offset {result['integer_offset']} "
          f"{result['fractional_offset']:+.4f} spacings")
    return 0


if __name__ == "__main__":
    sys.exit(main())
