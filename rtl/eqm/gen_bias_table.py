#!/usr/bin/env python3
# =============================================================================
# gen_bias_table.py : writes the decision-bias table of cdm_eqm_mer
# =============================================================================

import math
import os
import sys

import numpy as np

BIN_DROP = 4                 # 1/16 dB bins of the raw MER in 1/256 dB
BIN_W = 9
FIRST_BIN = 96               # 6 dB
LAST_BIN = 511               # 31.9375 dB, the last bin below 32 dB
BIAS_W = 12
GAIN_W = 16                  # class gains in Q3.13
GAIN_FRAC = 13
NODES = 96                   # Gauss-Legendre nodes per decision region
SPAN = 14.0                  # integration limit in noise deviations
SIDES = (("qpsk", 2), ("16qam", 4), ("64qam", 8))


# -----------------------------------------------------------------------------
# Decision statistics of one axis in AWGN
# -----------------------------------------------------------------------------
def axis_levels(side):
    """Levels of one axis of a square constellation of unit mean power."""
    step = math.sqrt(1.5 / (side * side - 1))
    return [(2 * index - (side - 1)) * step for index in range(side)]


def decided_mer_db(side, sigma):
    """Decision-directed MER, 10 log10(E|d|^2 / E|r - d|^2), for noise of
    deviation sigma per axis, by quadrature over every decision region."""
    signal, error = decided_moments(side, sigma)
    return 10 * np.log10(signal / error)


def decided_moments(side, sigma):
    """E[d^2] and E[(r - d)^2] on one axis for noise of deviation sigma."""
    levels = axis_levels(side)
    edges = [-math.inf] + [(levels[k] + levels[k + 1]) / 2 for k in range(side - 1)] + [math.inf]
    nodes, weights = np.polynomial.legendre.leggauss(NODES)
    sigma = np.atleast_1d(np.asarray(sigma, dtype=float))
    signal = np.zeros_like(sigma)
    error = np.zeros_like(sigma)
    for sent in levels:
        for region, level in enumerate(levels):
            low = np.maximum((edges[region] - sent) / sigma, -SPAN)
            high = np.minimum((edges[region + 1] - sent) / sigma, SPAN)
            width = np.maximum(high - low, 0.0)
            middle = (high + low) / 2
            t = middle[:, None] + width[:, None] / 2 * nodes[None, :]
            density = np.exp(-t * t / 2) / math.sqrt(2 * math.pi)
            scale = width / 2
            probability = scale * np.sum(weights * density, axis=1)
            offset = sent + sigma[:, None] * t - level
            power = scale * np.sum(weights * density * offset * offset, axis=1)
            signal += probability * level * level / side
            error += power / side
    return signal, error


def true_mer_db(sigma):
    return 10 * np.log10(1 / (2 * np.asarray(sigma) ** 2))


def sigma_for(side, raw_db):
    """Noise deviation whose decision-directed MER equals raw_db, by bisection
    on log sigma."""
    low = np.full(len(raw_db), math.log(1e-4))
    high = np.full(len(raw_db), math.log(10.0))
    for _ in range(80):
        middle = (low + high) / 2
        above = decided_mer_db(side, np.exp(middle)) > raw_db
        low = np.where(above, middle, low)
        high = np.where(above, high, middle)
    return np.exp((low + high) / 2)


def table(side):
    """Bias at the centre of every bin, rounded to 1/256 dB."""
    bins = np.arange(FIRST_BIN, LAST_BIN + 1)
    centre = (bins + 0.5) * 2 ** BIN_DROP / 256
    bias = centre - true_mer_db(sigma_for(side, centre))
    return [int(round(256 * value)) for value in bias]


def gains(side):
    """Signal and error gains of the CSI classes at the centre of every bin
    from 0 dB, as Q3.13 words: E[x^2] / E[d^2] and sigma^2 / E[(r - d)^2]."""
    bins = np.arange(0, LAST_BIN + 1)
    centre = (bins + 0.5) * 2 ** BIN_DROP / 256
    sigma = sigma_for(side, centre)
    signal, error = decided_moments(side, sigma)
    sent = np.mean(np.square(axis_levels(side)))
    scale = 2 ** GAIN_FRAC
    return ([int(round(scale * value)) for value in sent / signal],
            [int(round(scale * value)) for value in sigma ** 2 / error])


def check_monotonic(side):
    grid = np.exp(np.linspace(math.log(1e-3), math.log(3.0), 4000))
    mer = decided_mer_db(side, grid)
    if not np.all(np.diff(mer) < 0):
        raise SystemExit(f"decision-directed MER of {side} levels per axis is not monotonic")


# -----------------------------------------------------------------------------
# Package text
# -----------------------------------------------------------------------------
def function_text(name, values):
    lines = [f"  function automatic logic [BIAS_W-1:0] {name}(input logic [BIAS_BIN_W-1:0] bin);",
             "    case (bin)"]
    for offset, value in enumerate(values):
        if value != 0:
            label = f"{BIN_W}'d{FIRST_BIN + offset}:"
            lines.append(f"      {label:<8s} return {BIAS_W}'d{value};")
    lines += ["      default: return '0;", "    endcase", "  endfunction", ""]
    return lines


def gain_text(name, values):
    unity = 2 ** GAIN_FRAC
    lines = [f"  function automatic logic [GAIN_W-1:0] {name}(input logic [BIAS_BIN_W-1:0] bin);",
             "    case (bin)"]
    for bin_index, value in enumerate(values):
        if value != unity:
            label = f"{BIN_W}'d{bin_index}:"
            lines.append(f"      {label:<8s} return {GAIN_W}'d{value};")
    lines += [f"      default: return {GAIN_W}'d{unity};", "    endcase", "  endfunction", ""]
    return lines


def main():
    tables = {}
    class_gains = {}
    for name, side in SIDES:
        check_monotonic(side)
        values = table(side)
        if min(values) < 0 or max(values) >= 2 ** BIAS_W:
            raise SystemExit(f"{name}: bias outside 0 to {2 ** BIAS_W - 1}")
        if values[-1] != 0:
            raise SystemExit(f"{name}: bias not zero at the top bin")
        tables[name] = values
        class_gains[name] = gains(side)
        for kind, words in zip(("signal", "error"), class_gains[name]):
            if min(words) < 1 or max(words) >= 2 ** GAIN_W:
                raise SystemExit(f"{name}: {kind} gain outside the Q3.13 word")
            print(f"{name}: {kind} gain {min(words) / 2 ** GAIN_FRAC:.4f} to "
                  f"{max(words) / 2 ** GAIN_FRAC:.4f}")
        nonzero = [FIRST_BIN + index for index, value in enumerate(values) if value != 0]
        step = 2 ** BIN_DROP / 256
        print(f"{name}: {values[0] / 256:.3f} dB at {FIRST_BIN * step:.3f} dB raw, "
              f"zero from {(max(nonzero) + 1) * step:.4f} dB raw")

    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cdm_eqm_bias_pkg.sv")
    lines = [
        "// =============================================================================",
        "// cdm_eqm_bias_pkg.sv : decision bias of the raw MER, generated by gen_bias_table.py",
        "// =============================================================================",
        "",
        "package cdm_eqm_bias_pkg;",
        "",
        "  // verilog_format: off",
        f"  localparam int unsigned BIAS_BIN_DROP  = {BIN_DROP};        // 1/16 dB bins of the raw MER",
        f"  localparam int unsigned BIAS_BIN_W     = {BIN_W};",
        f"  localparam int unsigned BIAS_FIRST_BIN = {FIRST_BIN};       // 6 dB",
        f"  localparam int unsigned BIAS_LAST_BIN  = {LAST_BIN};      // 31.9375 dB",
        f"  localparam int unsigned BIAS_W         = {BIAS_W};",
        f"  localparam int unsigned GAIN_W         = {GAIN_W};",
        f"  localparam int unsigned GAIN_FRAC      = {GAIN_FRAC};",
        "  // verilog_format: on",
        "",
        "  // Excess of the decision-directed MER over the true MER in AWGN at the",
        "  // centre of each bin, 1/256 dB",
    ]
    for name, _ in SIDES:
        lines += function_text(f"bias_{name}", tables[name])
    lines += ["  // Gains of the signal and error sums of a CSI class against its raw MER,",
              "  // bins from 0 dB, Q3.13"]
    for name, _ in SIDES:
        lines += gain_text(f"signal_gain_{name}", class_gains[name][0])
        lines += gain_text(f"error_gain_{name}", class_gains[name][1])
    lines += ["endpackage", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
