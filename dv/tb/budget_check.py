#!/usr/bin/env python3
# =============================================================================
# budget_check.py : error power at each unit boundary against an ideal
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import numpy as np  # noqa: E402

from model import rx, tx  # noqa: E402
from model.common import CELL_UNIT, K, NU  # noqa: E402

# Limits from the noise budget of the architecture description, in dB below
# a unit data cell. Budget lines that share a boundary are added in power.
ADC_LIMIT_DB = -62.0
FRONT_END_LIMIT_DB = 10 * np.log10(10 ** -6.0 + 10 ** -7.5)
FFT_LIMIT_DB = -60.0
ESTIMATE_LIMIT_DB = 10 * np.log10(10 ** -6.0 + 10 ** -5.0)
EQUALIZER_LIMIT_DB = -60.0
MER_FLOOR_DB = 45.0

# Channel-estimate lines given in the implementation report, the 8K one from
# before the tuner word was confined to the guard. A floor test fails above
# the line of its base test.
EARLIER_ESTIMATE_DB = {
    "top_2k_budget_echo": -57.7,
    "top_2k_budget_flat": -61.7,
    "top_2k_budget_held": -57.7,
    "top_8k_budget_held": -53.3,
}
MIN_SYMBOLS = 8
LOCATE_SPAN = 64

# Field holding seq in each line of boundary.txt, after the tag
SEQ_FIELD = {"W": 3, "N": 4, "R": 4, "E": 6, "Q": 4}


def db(value):
    return 10 * np.log10(value)


# -----------------------------------------------------------------------------
# Boundary streams
# -----------------------------------------------------------------------------
def read_streams(path):
    """Symbols of each stream, keyed by seq, the last complete one kept."""
    streams = {tag: {} for tag in SEQ_FIELD}
    current = {tag: None for tag in SEQ_FIELD}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            tag = fields[0]
            if tag == "F":
                current = {key: None for key in SEQ_FIELD}
                continue
            if tag not in SEQ_FIELD:
                continue
            values = [int(x) for x in fields[1:]]
            if values[0]:
                current[tag] = []
            if current[tag] is None:
                continue
            current[tag].append(values)
            seq = SEQ_FIELD[tag]
            streams[tag][values[seq]] = current[tag]
    return streams


def complex_column(rows, re, im):
    data = np.array(rows)
    return data[:, re] + 1j * data[:, im]


# -----------------------------------------------------------------------------
# Ideal model of a received symbol
# -----------------------------------------------------------------------------
def echo_response(frequencies, echoes, nu):
    response = np.ones(frequencies.size, dtype=complex)
    for delay, gain_re, gain_im in echoes:
        response += (gain_re + 1j * gain_im) * np.exp(-2j * np.pi * frequencies * delay / nu)
    return response


def fit_delay(ratio, frequencies, nu):
    """Delay d (samples) maximizing |sum ratio exp(-j2 pi f d / nu)|."""
    pad = 16
    spectrum = np.zeros(nu * pad, dtype=complex)
    np.add.at(spectrum, frequencies % (nu * pad), ratio)
    profile = np.fft.fft(spectrum)
    delay = int(np.argmax(np.abs(profile))) / pad
    if delay > nu / 2:
        delay -= nu
    for step in (0.01, 0.001):
        trial = delay + np.arange(-10, 11) * step
        values = [abs(np.sum(ratio * np.exp(-2j * np.pi * frequencies * d / nu))) for d in trial]
        delay = trial[int(np.argmax(values))]
    return delay


def fit_symbol(value, reference, frequencies, nu):
    """Complex gain A and delay d with value ≈ A exp(j2 pi f d / nu) reference."""
    delay = fit_delay(value * np.conj(reference), frequencies, nu)
    model = reference * np.exp(2j * np.pi * frequencies * delay / nu)
    gain = np.vdot(model, value) / np.vdot(model, model)
    return gain * model, gain


def static_error(values, models, gains):
    """Error power against the models after one static response per carrier,
    which the equalizer removes with the channel, relative to |gain|^2."""
    ratios = np.array([v / m for v, m in zip(values, models)])
    response = np.mean(ratios, axis=0)
    error = sum(np.mean(np.abs(v - m * response) ** 2) for v, m in zip(values, models))
    power = sum(abs(g) ** 2 for g in gains)
    return error / power, response


# -----------------------------------------------------------------------------
# Float receiver on the ADC words
# -----------------------------------------------------------------------------
def locate(reference, window, guess):
    """Start of `window` in the float baseband. The first symbol is found with
    the whole window, because a piece of it also matches its cyclic prefix."""
    if guess is None:
        size = 1 << int(np.ceil(np.log2(reference.size + window.size)))
        score = np.fft.ifft(np.fft.fft(reference, size) * np.conj(np.fft.fft(window, size)))
        return int(np.argmax(np.abs(score[:reference.size - window.size])))
    piece = window[:256]
    first = max(0, guess - LOCATE_SPAN)
    last = min(reference.size - window.size, guess + LOCATE_SPAN)
    segment = reference[first:last + piece.size]
    score = np.abs(np.correlate(segment, piece, mode="valid"))
    return first + int(np.argmax(score))


def main(name, outdir, estimate_floor=False):
    failures = []
    earlier = EARLIER_ESTIMATE_DB.get(name.removesuffix("_floor"))
    if estimate_floor and earlier is None:
        print(f"{name}: no earlier channel-estimate figure")
        return 1
    sidecar_samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    nu = NU[config.mode]
    carriers = K[config.mode]
    frequencies = np.arange(carriers) - (carriers - 1) // 2
    bins = frequencies % nu
    echoes = sidecar.get("echoes") or []
    channel = echo_response(frequencies, echoes, nu)

    path = os.path.join(outdir, "boundary.txt")
    if not os.path.exists(path):
        print(f"{name}: missing boundary.txt")
        return 1
    streams = read_streams(path)
    symbols = int(sidecar["symbols"]) + 8
    built = tx.build_cells(config, symbols)
    cells, types = built["cells"], built["types"]
    data_cells = int(np.count_nonzero(types[0] == 0))

    # Transmitted symbol of each equalized symbol, best fit of the same phase
    sent = {}
    for seq, rows in streams["Q"].items():
        if len(rows) != data_cells:
            continue
        z = complex_column(rows, 1, 2) / CELL_UNIT
        phase = rows[0][5] % 4
        errors = [(np.sum(np.abs(z - cells[s][types[s] == 0]) ** 2), s)
                  for s in range(symbols) if s % 4 == phase]
        sent[seq] = min(errors)[1]

    complete = [seq for seq in sorted(sent)
                if len(streams["W"].get(seq, [])) == nu
                and len(streams["N"].get(seq, [])) == carriers
                and len(streams["R"].get(seq, [])) == carriers
                and len(streams["E"].get(seq, [])) == carriers
                and streams["E"][seq][0][7] == 1]
    print(f"METRIC {name} budget_symbols {len(complete)}")
    if len(complete) < MIN_SYMBOLS:
        print(f"{name}: {len(complete)} complete symbols, expected at least {MIN_SYMBOLS}")
        return 1

    baseband = rx.if_to_baseband(sidecar_samples, config.bandwidth)
    rows = {key: ([], [], []) for key in ("adc", "window", "fe", "bins", "rot", "y")}
    fft_error = fft_power = 0.0
    estimate_error = estimate_power = 0.0
    arithmetic_error = equalized_error = weighted_power = 0.0
    previous = None
    for seq in complete:
        c = cells[sent[seq]]
        reference = channel * c
        window = complex_column(streams["W"][seq], 1, 2)
        floating = np.fft.fft(window)[bins]

        # Front-end input: float receiver on the ADC words
        guess = None if previous is None else \
            previous[1] + (seq - previous[0]) * (nu + config.ng)
        start = locate(baseband, window, guess)
        previous = (seq, start)
        ideal_input = np.fft.fft(baseband[start:start + nu])[bins]
        for key, value in (("adc", ideal_input), ("window", floating)):
            model, gain = fit_symbol(value, reference, frequencies, nu)
            rows[key][0].append(value)
            rows[key][1].append(model)
            rows[key][2].append(gain)

        # Front end alone: window against the float receiver
        model, gain = fit_symbol(floating, ideal_input, frequencies, nu)
        rows["fe"][0].append(floating)
        rows["fe"][1].append(model)
        rows["fe"][2].append(gain * rows["adc"][2][-1])

        # FFT alone: bins against numpy's transform of the same window
        carrier_bins = complex_column(streams["N"][seq], 2, 3)
        scale = np.vdot(floating, carrier_bins) / np.vdot(floating, floating)
        fft_error += np.mean(np.abs(carrier_bins - scale * floating) ** 2)
        fft_power += abs(scale * rows["window"][2][-1]) ** 2

        rotated = complex_column(streams["R"][seq], 2, 3)
        estimate_rows = streams["E"][seq]
        y = complex_column(estimate_rows, 2, 3)
        h = complex_column(estimate_rows, 4, 5)
        for key, value in (("bins", carrier_bins), ("rot", rotated), ("y", y)):
            model, gain = fit_symbol(value, reference, frequencies, nu)
            rows[key][0].append(value)
            rows[key][1].append(model)
            rows[key][2].append(gain)

        # Estimate against the channel that the estimator's own cells carry
        true_channel = rows["y"][1][-1] / c
        estimate_error += np.mean(np.abs(h - true_channel) ** 2)
        estimate_power += abs(rows["y"][2][-1]) ** 2

        # Equalizer: arithmetic against y/h and result against the cells sent
        data = types[sent[seq]] == 0
        z = complex_column(streams["Q"][seq], 1, 2) / CELL_UNIT
        weight = np.abs(h[data]) ** 2
        arithmetic_error += np.sum(weight * np.abs(z - y[data] / h[data]) ** 2)
        equalized_error += np.sum(weight * np.abs(z - c[data]) ** 2)
        weighted_power += np.sum(weight * np.abs(c[data]) ** 2)

    figures = {}
    for key, (values, models, gains) in rows.items():
        figures[key], _ = static_error(values, models, gains)
    figures["fft"] = fft_error / fft_power
    figures["estimate"] = estimate_error / estimate_power
    figures["equalizer"] = arithmetic_error / weighted_power
    mer = -db(equalized_error / weighted_power)

    labels = [
        ("adc", "ADC words through a float receiver", ADC_LIMIT_DB),
        ("fe", "Front end against the float receiver", FRONT_END_LIMIT_DB),
        ("window", "FFT window samples", None),
        ("fft", "FFT against numpy on the same window", FFT_LIMIT_DB),
        ("bins", "FFT carriers", None),
        ("rot", "Rotated carriers", None),
        ("y", "Cells at the estimator output", None),
        ("estimate", "Channel estimate", ESTIMATE_LIMIT_DB),
        ("equalizer", "Equalizer arithmetic", EQUALIZER_LIMIT_DB),
    ]
    for key, label, limit in labels:
        value = db(figures[key])
        limit_text = "" if limit is None else f" limit {limit:.1f}"
        print(f"METRIC {name} budget_{key}_db {value:.2f}{limit_text} ({label})")
        if limit is not None and value > limit:
            failures.append(f"{label}: {value:.2f} dB above {limit:.1f} dB")
    if earlier is not None:
        estimate = db(figures["estimate"])
        print(f"METRIC {name} budget_estimate_earlier_db {estimate:.2f} earlier {earlier:.1f} "
              f"limit {ESTIMATE_LIMIT_DB:.1f}{' floor' if estimate_floor else ''}")
        if estimate_floor and estimate > earlier:
            failures.append(f"channel estimate {estimate:.2f} dB above the earlier {earlier:.1f} dB")
    print(f"METRIC {name} budget_equalized_mer_db {mer:.2f} floor {MER_FLOOR_DB:.1f}")
    if mer < MER_FLOOR_DB:
        failures.append(f"equalized MER {mer:.2f} dB under {MER_FLOOR_DB:.1f} dB")

    for failure in failures:
        print(f"{name}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
