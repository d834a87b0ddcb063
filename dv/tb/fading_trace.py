#!/usr/bin/env python3
# =============================================================================
# fading_trace.py : block boundaries against the model, symbol by symbol
# =============================================================================

import argparse
import os
import sys

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE)))
sys.path.insert(0, HERE)

import numpy as np  # noqa: E402

import fading_check  # noqa: E402
from model import rx, tx  # noqa: E402
from model.common import CELL_UNIT, K  # noqa: E402

SAMPLE_FULL = 32767
PATHS_SHOWN = 2
PATH_LEVEL_DB = 10.0


# -----------------------------------------------------------------------------
# Streams by window
# -----------------------------------------------------------------------------
def read_streams(path):
    """Symbols of each tag as lists of int rows, keyed by the order of the
    latest window of the same seq, as fading_check numbers its windows."""
    seq_field = {"W": 3, "N": 4, "R": 4, "E": 6, "Q": 4}
    streams = {tag: {} for tag in seq_field}
    current = {tag: None for tag in seq_field}
    latest = {}
    windows = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            tag = fields[0]
            if tag == "F":
                current = {key: None for key in seq_field}
                continue
            values = [int(x) for x in fields[1:]]
            if values[0]:
                seq = values[seq_field[tag]]
                if tag == "W":
                    latest[seq] = windows
                    windows += 1
                order = latest.get(seq)
                current[tag] = None if order is None else []
                if order is not None:
                    streams[tag][order] = current[tag]
            if current[tag] is not None:
                current[tag].append(values)
    return streams


def column(rows, re, im):
    data = np.array(rows)
    return data[:, re] + 1j * data[:, im]


def db(value):
    return 10 * np.log10(max(value, 1e-30))


def fit_error_db(value, reference):
    """Error of value against one complex gain times reference, in dB of value."""
    gain = np.vdot(reference, value) / max(np.vdot(reference, reference).real, 1e-30)
    return db(np.sum(np.abs(value - gain * reference) ** 2) / np.sum(np.abs(value) ** 2)), gain


def paths(response, nu):
    """Delays (samples, -nu/2 to nu/2) of the strongest taps of a carrier
    response, PATH_LEVEL_DB apart from the peak at most."""
    spectrum = np.zeros(nu, dtype=complex)
    frequency = np.arange(response.size) - (response.size - 1) // 2
    spectrum[frequency % nu] = response
    profile = np.abs(np.fft.ifft(spectrum)) ** 2
    order = np.argsort(profile)[::-1]
    chosen = []
    for tap in order:
        if profile[tap] < profile[order[0]] * 10 ** (-PATH_LEVEL_DB / 10):
            break
        if all(min(abs(tap - other), nu - abs(tap - other)) > 8 for other in chosen):
            chosen.append(int(tap))
        if len(chosen) == PATHS_SHOWN:
            break
    return [tap - nu if tap >= nu // 2 else tap for tap in chosen]


# -----------------------------------------------------------------------------
# Trace
# -----------------------------------------------------------------------------
def trace(outdir, first_symbol, last_symbol):
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    receiver = rx.make_receiver(sidecar)
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    lead = sidecar.get("lead_samples", 0) or 0
    carriers = K[config.mode]
    frequency = np.arange(carriers) - (carriers - 1) // 2
    marks, _, _, gains, _ = fading_check.read_fading(os.path.join(outdir, "fading.txt"))
    boundary = os.path.join(outdir, "boundary.txt")
    windows, _, _ = fading_check.read_boundary(boundary, nu)
    streams = read_streams(boundary)

    # Model at the block's windows
    baseband = rx.if_to_baseband(samples, config.bandwidth)
    starts, symbol_of = fading_check.window_starts(baseband, windows, period, ng, lead)
    result = rx.decode_at_windows(receiver, fading_check.undo_tuner(samples, gains), starts, lead)
    row_of = {int(s): row for row, s in enumerate(result["symbols"])}
    built = tx.build_cells(config, int(result["symbols"][-1]) + 8)
    # Tuner steps are counted in ADC samples
    gain_samples = np.array([g[0] for g in gains])
    adc_per_sample = samples.size / baseband.size

    print("o_lock marks: " + ", ".join(f"{m[0]} {m[1]:.2f}" for m in marks))
    print("sym  seq  off  steps Wrms  Wfull match  fft_dB  R_dB  Rdelay  y=R  "
          "Eerr_blk Eerr_mdl  blk_paths     true_paths    mdl_paths   MER_blk MER_mdl")
    for order in sorted(symbol_of, key=lambda index: symbol_of[index]):
        symbol = symbol_of[order]
        if symbol < first_symbol or symbol > last_symbol:
            continue
        window_rows = streams["W"].get(order)
        if window_rows is None or len(window_rows) != nu:
            continue
        window = column(window_rows, 1, 2)
        full = int(np.count_nonzero((np.abs(window.real) >= SAMPLE_FULL)
                                    | (np.abs(window.imag) >= SAMPLE_FULL)))
        start = starts.get(symbol)
        offset = (start - (lead + symbol * period + ng)) if start is not None else 0
        symbol_start = (lead + symbol * period) * adc_per_sample
        steps = int(np.count_nonzero((gain_samples > symbol_start)
                                     & (gain_samples <= symbol_start + period * adc_per_sample)))
        match = 0.0
        if start is not None:
            reference = baseband[start:start + nu]
            match = abs(np.vdot(reference, window)) / (np.linalg.norm(reference)
                                                       * np.linalg.norm(window) + 1e-30)
        level = np.sqrt(np.mean(np.abs(window) ** 2))
        text = (f"{symbol:4d} {windows[order][0]:4d} {offset:4d} {steps:5d} {level:6.0f}"
                f" {full:5d} {match:5.3f}")

        # FFT against numpy on the same window
        bins = streams["N"].get(order)
        fft_db = np.nan
        if bins is not None and len(bins) == carriers:
            value = column(bins, 2, 3)
            fft_db, _ = fit_error_db(value, np.fft.fft(window)[frequency % nu])
        text += f" {fft_db:7.1f}"

        # Rotated cells against the model's cells, one gain and delay
        model_row = row_of.get(symbol)
        rotated = streams["R"].get(order)
        cells = built["cells"][symbol]
        rot_db = delay = np.nan
        if rotated is not None and len(rotated) == carriers and model_row is not None:
            value = column(rotated, 2, 3)
            model_cells = result["equalized"][model_row] * result["channel"][model_row]
            delay = fading_check_delay(value, model_cells, frequency, nu)
            shifted = model_cells * np.exp(2j * np.pi * frequency * delay / nu)
            rot_db, _ = fit_error_db(value, shifted)
        text += f" {rot_db:6.1f} {delay:7.2f}"

        # Estimator: its y against R, its h against y over the cells sent
        estimate = streams["E"].get(order)
        est_db = model_db = np.nan
        block_paths = true_paths = model_paths = []
        same = "-"
        if estimate is not None and len(estimate) == carriers and estimate[0][7] == 1:
            y = column(estimate, 2, 3)
            h = column(estimate, 4, 5)
            if rotated is not None and len(rotated) == carriers:
                same = "yes" if np.array_equal(y, column(rotated, 2, 3)) else "no"
            truth = y / cells
            _, gain = fit_error_db(h, truth)
            est_db = db(np.sum(np.abs(h - gain * truth) ** 2) / np.sum(np.abs(gain * truth) ** 2))
            block_paths = paths(h, nu)
            true_paths = paths(truth, nu)
        if model_row is not None and result["valid"][model_row]:
            channel = result["channel"][model_row]
            truth = result["equalized"][model_row] * channel / cells
            model_db = db(np.sum(np.abs(channel - truth) ** 2) / np.sum(np.abs(truth) ** 2))
            model_paths = paths(channel, nu)
        text += (f"  {same:3s} {est_db:8.1f} {model_db:8.1f}  {str(block_paths):13s} "
                 f"{str(true_paths):13s} {str(model_paths):13s}")

        # Equalized cells against those sent
        equalized = streams["Q"].get(order)
        data = built["types"][symbol] == 0
        block_mer = model_mer = np.nan
        if equalized is not None and len(equalized) == int(np.count_nonzero(data)):
            z = column(equalized, 1, 2) / CELL_UNIT
            weight = np.array([r[3] for r in equalized], dtype=float) ** 2
            block_mer = db(np.sum(weight * np.abs(cells[data]) ** 2)
                           / np.sum(weight * np.abs(z - cells[data]) ** 2))
        if model_row is not None:
            model_mer = result["mer_symbol_db"][model_row]
        text += f" {block_mer:7.1f} {model_mer:7.1f}"
        print(text)


def fading_check_delay(value, reference, frequency, nu):
    """Delay d that best turns reference into value, exp(j2 pi f d / nu)."""
    ratio = value * np.conj(reference)
    pad = 16
    spectrum = np.zeros(nu * pad, dtype=complex)
    np.add.at(spectrum, frequency % (nu * pad), ratio)
    delay = int(np.argmax(np.abs(np.fft.fft(spectrum)))) / pad
    return delay - nu if delay > nu / 2 else delay


def main():
    parser = argparse.ArgumentParser(
        description="Boundary streams of a recorded fading run against the model, by symbol")
    parser.add_argument("outdir")
    parser.add_argument("--first", type=int, default=0, help="first transmitted symbol shown")
    parser.add_argument("--last", type=int, default=1 << 30, help="last transmitted symbol shown")
    args = parser.parse_args()
    trace(args.outdir, args.first, args.last)
    return 0


if __name__ == "__main__":
    sys.exit(main())
