#!/usr/bin/env python3
# =============================================================================
# gen.py : FFT windows of a two-path channel for the impulse-response path
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "chest_echo"))
import chest_model as model  # noqa: E402

SCALE_SHIFT = {"2k": 5, "8k": 6}
GUARD = 32
SYMBOLS = 16
FIRST_PHASE = 1
SEED = 11
# Two paths inside the 1/32 guard, the second 6 dB down
GAINS = (1.0, 0.5 * np.exp(0.7j))


def windows(cells, mode):
    """Time samples at the FFT input level, carrier k at bin (k - (K-1)/2) mod Nu."""
    nu = model.NU[mode]
    count = model.K[mode]
    bins = (np.arange(count) - (count - 1) // 2) % nu
    spectrum = np.zeros((cells.shape[0], nu), dtype=complex)
    spectrum[:, bins] = cells
    samples = np.fft.ifft(spectrum, axis=1) * 2 ** SCALE_SHIFT[mode]
    return (np.clip(np.round(samples.real), -32767, 32767)
            + 1j * np.clip(np.round(samples.imag), -32767, 32767))


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    words = model.load_interp()
    with open(os.path.join(outdir, "interp.hex"), "w") as handle:
        handle.writelines(f"{value:08x}\n" for value in words)
    with open(os.path.join(outdir, "config.txt"), "w") as handle:
        for index, mode in enumerate(("2k", "8k")):
            paths = model.echo_paths(mode, GUARD, 0.9, GAINS)
            response = model.channel(mode, paths)
            cp, tps, seed = model.load_lists(mode)
            cells, _, _ = model.transmit(rng, mode, SYMBOLS, FIRST_PHASE, response, cp, tps, seed)
            samples = windows(cells, mode)
            with open(os.path.join(outdir, f"samples_{index}.hex"), "w") as out:
                for value in samples.reshape(-1):
                    out.write(f"{int(value.real) & 0xFFFF:04x}{int(value.imag) & 0xFFFF:04x}\n")
            for name, values in (("cp", cp), ("tps", tps)):
                with open(os.path.join(outdir, f"{name}_{index}.hex"), "w") as out:
                    out.writelines(f"{value:04x}\n" for value in values)
            handle.write(f"{1 if mode == '8k' else 0} {SYMBOLS} {model.NU[mode] // GUARD} "
                         f"{seed} {len(cp)} {len(tps)}\n")
            np.savez(os.path.join(outdir, f"expected_{index}.npz"), mode=mode,
                     first_phase=FIRST_PHASE, symbols=SYMBOLS, seed=seed)


if __name__ == "__main__":
    main()
