# =============================================================================
# ofdm.py : simple OFDM baseband generator for the unit tests
# =============================================================================
import os

import numpy as np

NU = {0: 2048, 1: 8192}
K = {0: 1705, 1: 6817}
GUARD_DIV = {0: 32, 1: 16, 2: 8, 3: 4}
PILOT_BOOST = 4.0 / 3.0
CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")


def continual_pilots(mode):
    name = "cp_2k.hex" if mode == 0 else "cp_8k.hex"
    with open(os.path.join(CASES_DIR, name)) as handle:
        return np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)


def carrier_cells(mode, symbols, rng, pilot_phase=None):
    """QPSK cells on K carriers, continual pilots boosted with a fixed sign."""
    count = K[mode]
    cells = (rng.choice([-1.0, 1.0], (symbols, count)) +
             1j * rng.choice([-1.0, 1.0], (symbols, count))) / np.sqrt(2.0)
    pilots = continual_pilots(mode)
    sign_rng = np.random.default_rng(1234 + mode)
    signs = sign_rng.choice([-1.0, 1.0], len(pilots))
    cells[:, pilots] = PILOT_BOOST * signs
    return cells


def modulate(mode, guard, cells):
    """Time samples of whole symbols, guard first, unit RMS per sample."""
    nu = NU[mode]
    ng = nu // GUARD_DIV[guard]
    count = K[mode]
    bins = (np.arange(count) - (count - 1) // 2) % nu
    out = []
    for row in cells:
        spectrum = np.zeros(nu, dtype=complex)
        spectrum[bins] = row
        body = np.fft.ifft(spectrum) * nu / np.sqrt(count)
        out.append(np.concatenate([body[-ng:], body]))
    return np.concatenate(out)


def channel(signal, rng, echo_delay=0, echo_gain=0.0, snr_db=None, offset=0.0, nu=2048):
    out = signal.astype(complex).copy()
    if echo_gain != 0.0:
        delayed = np.concatenate([np.zeros(echo_delay, dtype=complex), signal[:len(signal) - echo_delay]])
        out = out + echo_gain * delayed
    if offset != 0.0:
        out = out * np.exp(2j * np.pi * offset * np.arange(len(out)) / nu)
    if snr_db is not None:
        power = np.mean(np.abs(out) ** 2)
        sigma = np.sqrt(power / 10 ** (snr_db / 10) / 2)
        out = out + sigma * (rng.standard_normal(len(out)) + 1j * rng.standard_normal(len(out)))
    return out


def quantize(signal, rms):
    scale = rms / np.sqrt(np.mean(np.abs(signal) ** 2))
    re = np.clip(np.round(signal.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(signal.imag * scale), -32768, 32767).astype(np.int64)
    return re, im


def write_samples(path, re, im):
    with open(path, "w") as handle:
        for a, b in zip(re, im):
            handle.write("%04x%04x\n" % (a & 0xFFFF, b & 0xFFFF))
