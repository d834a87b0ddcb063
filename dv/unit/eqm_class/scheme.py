# =============================================================================
# scheme.py : model of the CSI class readout of the equalizer
# =============================================================================

import math

import numpy as np
from scipy.special import ndtr

CLASS_EDGES = (6, 8, 10, 12, 15, 19, 23, 29, 36, 46, 58, 72, 91)
CLASSES = len(CLASS_EDGES) + 1
GAIN_ONE = 8192
GAIN_BINS = 512              # 1/16 dB bins from 0 dB
BIN = 16
DB_MAX = 32767
MANT_W = 16
CLASS_SHIFT_MAX = 40
FINAL_SHIFT_MAX = 24
PRODUCT_DROP = 3
EXP_BASE = 25
SIDES = {"qpsk": 2, "16qam": 4, "64qam": 8}


def cell_class(csi):
    return sum(1 for edge in CLASS_EDGES if csi >= edge)


def leading_one(value):
    return value.bit_length() - 1 if value > 0 else 0


def mantissa(value, position):
    shift = MANT_W - 1 - position
    return value << shift if shift >= 0 else value >> -shift


def db256(num, den):
    if den == 0:
        return float(DB_MAX)
    if num == 0:
        return float(-DB_MAX)
    return 2560.0 * math.log10(num / den)


# -----------------------------------------------------------------------------
# Gains from the Gaussian moments of each decision region, in closed form
# -----------------------------------------------------------------------------
def moments(side, sigma):
    """E[d^2] and E[(r - d)^2] on one axis of unit-power levels."""
    step = math.sqrt(1.5 / (side * side - 1))
    levels = [(2 * index - (side - 1)) * step for index in range(side)]
    edges = [-np.inf] + [(levels[k] + levels[k + 1]) / 2 for k in range(side - 1)] + [np.inf]
    signal = np.zeros_like(sigma)
    error = np.zeros_like(sigma)

    def density(t):
        return np.where(np.isfinite(t), np.exp(-np.minimum(t * t, 1e4) / 2) / math.sqrt(2 * math.pi), 0.0)

    def t_density(t):
        return np.where(np.isfinite(t), np.nan_to_num(t) * density(t), 0.0)

    for sent in levels:
        for region, level in enumerate(levels):
            low = (edges[region] - sent) / sigma
            high = (edges[region + 1] - sent) / sigma
            mass = ndtr(high) - ndtr(low)
            first = density(low) - density(high)
            second = mass - (t_density(high) - t_density(low))
            offset = sent - level
            error += (sigma * sigma * second + 2 * offset * sigma * first + offset * offset * mass) / side
            signal += level * level * mass / side
    return signal, error


def gain_tables():
    """G_S and G_E of every bin, per constellation."""
    centre = (np.arange(GAIN_BINS) + 0.5) * BIN / 256
    tables = {}
    for const, side in SIDES.items():
        low = np.full(GAIN_BINS, -12.0)
        high = np.full(GAIN_BINS, 3.0)
        for _ in range(70):
            middle = (low + high) / 2
            signal, error = moments(side, np.exp(middle))
            above = 10 * np.log10(signal / error) > centre
            low = np.where(above, middle, low)
            high = np.where(above, high, middle)
        sigma = np.exp((low + high) / 2)
        signal, error = moments(side, sigma)
        tables[const] = (np.round(GAIN_ONE * 0.5 / signal).astype(int),
                         np.round(GAIN_ONE * sigma * sigma / error).astype(int))
    return tables


def gain_bins(value, slack):
    """Bins the class value may fall in when the dB path errs by slack."""
    found = set()
    for edge in (-slack, slack):
        raw = value + edge
        if value >= DB_MAX:
            found.add(GAIN_BINS - 1)
        elif value <= -DB_MAX:
            found.add(0)
        else:
            found.add(min(GAIN_BINS - 1, max(0, math.floor(raw / BIN))))
    return sorted(found)


# -----------------------------------------------------------------------------
# Readout of one symbol or window
# -----------------------------------------------------------------------------
def readout(signals, errors, const, decision, tables, slack):
    """Corrected sums of the classes and the range of 10 log10(S'/E') in
    1/256 dB, before the correction register and C_s. signals and errors are
    the class sums as integers. Returns a dict with the mantissas, the class
    values and the range of the readout and of E' (as E' itself)."""
    signals = [int(value) for value in signals]
    errors = [int(value) for value in errors]
    total_signal, total_error = sum(signals), sum(errors)
    if not decision:
        value = db256(total_signal, total_error)
        return {"low": value, "high": value, "error_low": total_error, "error_high": total_error,
                "signal_mant": None, "error_mant": None, "values": None}
    signal_pos, error_pos = leading_one(total_signal), leading_one(total_error)
    signal_mant = [mantissa(value, signal_pos) for value in signals]
    error_mant = [mantissa(value, error_pos) for value in errors]
    difference = signal_pos - error_pos
    num_shift = min(max(difference, 0), CLASS_SHIFT_MAX)
    den_shift = min(max(-difference, 0), CLASS_SHIFT_MAX)
    signal_gain, error_gain = tables[const]
    bounds = {"s_low": 0, "s_high": 0, "e_low": 0, "e_high": 0}
    values = []
    for s_value, e_value in zip(signal_mant, error_mant):
        value = db256(s_value << num_shift, e_value << den_shift)
        values.append(value)
        s_terms = [(s_value * int(signal_gain[b])) >> PRODUCT_DROP for b in gain_bins(value, slack)]
        e_terms = [(e_value * int(error_gain[b])) >> PRODUCT_DROP for b in gain_bins(value, slack)]
        bounds["s_low"] += min(s_terms)
        bounds["s_high"] += max(s_terms)
        bounds["e_low"] += min(e_terms)
        bounds["e_high"] += max(e_terms)
    num_shift = min(max(difference, 0), FINAL_SHIFT_MAX)
    den_shift = min(max(-difference, 0), FINAL_SHIFT_MAX)
    low = db256(bounds["s_low"] << num_shift, bounds["e_high"] << den_shift)
    high = db256(bounds["s_high"] << num_shift, bounds["e_low"] << den_shift)
    scale = 2.0 ** (error_pos - EXP_BASE)
    return {"low": low, "high": high, "error_low": bounds["e_low"] * scale,
            "error_high": bounds["e_high"] * scale, "signal_mant": signal_mant,
            "error_mant": error_mant, "values": values, "bounds": bounds}
