#!/usr/bin/env python3
# =============================================================================
# gen.py : pre-pass and carrier bins for the rotator, with the numpy model
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing"))
import ofdm  # noqa: E402

MODE = 0
GUARD = 2
SYMBOLS = 14
CELL_UNIT = 4096
STEP_SYMBOL = 6
STEP_RAD = np.deg2rad(5.0)
DRIFT_RAD = 0.37
# Carrier step: the drift rises by RATE_STEP_RAD a symbol from RATE_STEP_SYMBOL
RATE_STEP_RAD = 0.8
RATE_STEP_SYMBOL = 10
WIDENED_SYMBOL = 4
# Leak and snap of the smooth phase's rate, tracking unit datasheet section 4.4
RATE_LEAK = 3
RATE_SNAP_RAD = 2 * np.pi / 16
# Window shift W per symbol, samples the window has moved earlier
SHIFTS = [0] * 9 + [1, 1, 3, 3, 3]


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(3)
    nu = ofdm.NU[MODE]
    ng = nu // ofdm.GUARD_DIV[GUARD]
    count = ofdm.K[MODE]
    centre = (count - 1) // 2
    cells = ofdm.carrier_cells(MODE, SYMBOLS, rng)
    stream = ofdm.modulate(MODE, GUARD, cells)
    stream = ofdm.channel(stream, rng, echo_delay=40, echo_gain=0.5 * np.exp(0.7j), snr_db=40.0, nu=nu)
    scale = CELL_UNIT * np.sqrt(count) / nu
    pilots = ofdm.continual_pilots(MODE)
    centred = np.arange(count) - centre
    bins = centred % nu

    model_phase = 0.0
    smooth = 0.0
    leaked = 0.0
    rate = 0.0
    model_bends = []
    previous = None
    meta = []
    expected_rows = []
    model_phases = []
    with open(os.path.join(outdir, "prepass.txt"), "w") as pre, \
            open(os.path.join(outdir, "carriers.txt"), "w") as car:
        for symbol in range(SYMBOLS):
            shift = SHIFTS[symbol]
            start = symbol * (nu + ng) + ng - shift
            spectrum = np.fft.fft(stream[start:start + nu]) * scale
            common = DRIFT_RAD * symbol + (STEP_RAD if symbol == STEP_SYMBOL else 0.0)
            common += RATE_STEP_RAD * max(symbol - RATE_STEP_SYMBOL, 0)
            spectrum = spectrum * np.exp(1j * common)
            values = spectrum[bins]
            quantized = np.round(values.real) + 1j * np.round(values.imag)

            # Pre-pass, widened on one symbol
            rows = []
            for p in pilots:
                span = range(-8, 9) if symbol == WIDENED_SYMBOL else (0,)
                for m in span:
                    value = spectrum[(p + m - centre) % nu]
                    rows.append((p + m, int(np.round(value.real)), int(np.round(value.imag))))
            for carrier, re, im in rows:
                pre.write(f"{carrier} {re} {im}\n")
            for k in range(count):
                car.write(f"{k} {int(quantized[k].real)} {int(quantized[k].imag)}\n")
            meta.append((symbol, len(rows), shift))

            # Model: ramp on the centred index, accumulated common phase
            ramp = 2 * np.pi * centred * shift / nu
            rotated = quantized * np.exp(1j * ramp)
            pilot_now = rotated[pilots]
            if previous is not None:
                product = np.sum(pilot_now * np.conj(previous))
                increment = np.angle(product)
                model_phase += increment
                departure = (increment - rate + np.pi) % (2 * np.pi) - np.pi
                # The power of every pass of this stimulus is the same, so
                # each pass is strong enough to snap
                if abs(departure) > RATE_SNAP_RAD:
                    smooth += increment
                    leaked = product
                else:
                    smooth += rate
                    leaked += (product - leaked) / 2**RATE_LEAK
                rate = np.angle(leaked)
            previous = pilot_now
            model_phases.append(model_phase)
            model_bends.append(model_phase - smooth)
            expected = rotated * np.exp(-1j * model_phase)
            for k in range(count):
                expected_rows.append((symbol, k, expected[k].real, expected[k].imag,
                                      cells[symbol, k].real, cells[symbol, k].imag))
    with open(os.path.join(outdir, "symbols.txt"), "w") as handle:
        handle.write(f"{SYMBOLS} {count}\n")
        for row in meta:
            handle.write(" ".join(str(v) for v in row) + "\n")
    np.savetxt(os.path.join(outdir, "expected.txt"), np.array(expected_rows), fmt="%.4f")
    np.savetxt(os.path.join(outdir, "model_phase.txt"), np.array(model_phases), fmt="%.8f")
    np.savetxt(os.path.join(outdir, "model_bend.txt"), np.array(model_bends), fmt="%.8f")


if __name__ == "__main__":
    main()
