# =============================================================================
# doppler_loop.py : carrier loop and Doppler readout under path Doppler
# =============================================================================

import argparse
import os

import numpy as np

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases")
OSCILLATORS = 16
PILOT_BOOST = 4.0 / 3.0
BASEBAND_RATE = 64e6 / 7
NU = {"2k": 2048, "8k": 8192}
CENTRE = {"2k": 852, "8k": 3408}


def pilots(mode):
    with open(os.path.join(CASES, f"cp_{mode}.hex")) as handle:
        carriers = [int(line, 16) for line in handle if line.strip()]
    return np.array(carriers) - CENTRE[mode]


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def fading(rng, draws, paths, doppler, times):
    """Sum-of-sinusoids gains of the testbench, unit power per path."""
    gains = np.zeros((draws, paths, len(times)), complex)
    for draw in range(draws):
        for path in range(paths):
            n = np.arange(OSCILLATORS)
            alpha = (2 * np.pi * (n + 1) - np.pi + 2 * np.pi * rng.uniform(size=OSCILLATORS) / 4) / (
                4 * OSCILLATORS)
            step = 2 * np.pi * doppler * np.cos(alpha) / BASEBAND_RATE
            phase_i = 2 * np.pi * rng.uniform(size=OSCILLATORS)
            phase_q = 2 * np.pi * rng.uniform(size=OSCILLATORS)
            angle = np.outer(times, step)
            gains[draw, path] = (np.cos(angle + phase_i).sum(1) + 1j * np.sin(angle + phase_q).sum(1))
    return gains / np.sqrt(OSCILLATORS * paths)


class Channel:
    def __init__(self, mode, guard, doppler, cn_db, delays, symbols, draws, seed):
        self.nu = NU[mode]
        self.ng = self.nu * guard
        self.period = self.nu + self.ng
        self.k = pilots(mode)
        rng = np.random.default_rng(seed)
        times = np.arange(symbols) * self.period + self.ng + self.nu / 2
        gains = fading(rng, draws, len(delays), doppler, times)
        steer = np.exp(-2j * np.pi * np.outer(delays, self.k) / self.nu)
        self.h = PILOT_BOOST * np.einsum("dps,pk->dsk", gains, steer)
        sigma = np.sqrt(10 ** (-cn_db / 10) / 2)
        self.noise = sigma * (rng.standard_normal(self.h.shape) + 1j * rng.standard_normal(self.h.shape))
        self.y = self.h + self.noise
        self.draws, self.symbols = draws, symbols

    def spacing(self, turns):
        return turns * self.nu / self.period


def angle_turns(values):
    return np.angle(values) / (2 * np.pi)


# -----------------------------------------------------------------------------
# Open-loop wander
# -----------------------------------------------------------------------------
def wander(channel, windows):
    z = channel.y[:, 1:] * np.conj(channel.y[:, :-1])
    sums = z.sum(2)
    rows = [("per symbol", channel.spacing(angle_turns(sums)).std())]
    for window in windows:
        kernel = np.ones(window)
        block = np.array([np.convolve(s, kernel, "valid") for s in sums])
        mean_angle = np.array([np.convolve(a, kernel / window, "valid") for a in angle_turns(sums)])
        rows.append((f"sum over {window}", channel.spacing(angle_turns(block)).std()))
        rows.append((f"angles over {window}", channel.spacing(mean_angle).std()))
    return rows


# -----------------------------------------------------------------------------
# Closed carrier loop at the tracking gains
# -----------------------------------------------------------------------------
def hold(channel, acc_log2, window_log2, threshold, gains, settle, step=0.0, step_at=None):
    """Runs the tracking set from a zero residual, returns the detector and word figures.

    A carrier step of `step` spacings from symbol `step_at` also returns the first
    symbol at which the detector filter passed the threshold."""
    kp, ki, kr = gains
    nu, ng = channel.nu, channel.ng
    leak = 1.0 - 2.0 ** -acc_log2
    draws, symbols = channel.draws, channel.symbols
    words = np.zeros((draws, symbols + 3))
    accumulated = np.zeros(draws, complex)
    ramp = np.zeros(draws)
    integ = np.zeros(draws)
    detect = np.zeros(draws)
    peak = np.zeros(draws)
    residual = np.zeros((draws, symbols))
    phase = np.zeros(draws)
    old = channel.y[:, 0]
    offset = np.zeros(symbols + 3)
    if step_at is not None:
        offset[step_at:] = step
    fall = np.full(draws, -1)
    for s in range(1, symbols):
        rho_prev, rho = words[:, s - 1] + offset[s - 1], words[:, s] + offset[s]
        residual[:, s] = rho
        turn = (rho_prev * nu / 2 + rho * (ng + nu / 2)) / nu
        phase += turn
        new = channel.y[:, s] * np.exp(2j * np.pi * phase)[:, None]
        product = (new * np.conj(old)).sum(1)
        old = new
        accumulated = accumulated * leak + product if acc_log2 else product
        error = angle_turns(accumulated) * 2 ** 16
        ramp += error * 2.0 ** -kr
        integ += error * 2.0 ** -ki + ramp
        out = integ + error * 2.0 ** -kp
        words[:, s + 2] = -out * 2.0 ** -16
        detect += (error - detect) * 2.0 ** -window_log2
        if s > settle:
            peak = np.maximum(peak, np.abs(detect))
        if step_at is not None and s >= step_at:
            fall[(fall < 0) & (np.abs(detect) > threshold)] = s - step_at
    lost = (peak > threshold).mean()
    if step_at is not None:
        return fall, residual
    return lost, peak, residual[:, settle:]


def periods_over(residual, limit):
    """Longest run of symbols with the residual above the limit, per draw."""
    longest = np.zeros(residual.shape[0], int)
    for draw, row in enumerate(np.abs(residual) > limit):
        run = 0
        for over in row:
            run = run + 1 if over else 0
            longest[draw] = max(longest[draw], run)
    return longest


def invariant_count(window_log2, acc_log2):
    n = int(np.ceil(np.log(3) / -np.log(1 - 2.0 ** -window_log2)))
    return n + 2 ** acc_log2 + 1


# -----------------------------------------------------------------------------
# Doppler readout
# -----------------------------------------------------------------------------
def ratio_curve(points=4096):
    """1 - r^2 against the spread, r = J0(2x)/J0(x) the coherence ratio of a Jakes spectrum."""
    from scipy.special import j0
    spread = np.linspace(0, 8192, points)
    x = 2 * np.pi * spread / 2 ** 16
    return 1 - (j0(2 * x) / j0(x)) ** 2, spread


def spread_from_ratio(loss):
    curve, spread = ratio_curve()
    return np.interp(np.clip(loss, 0, None), curve, spread)


def readout(channel, avg_log2):
    """Spread from the ratio of the lag-2 and lag-1 coherences over blocks of 2^n symbols."""
    y = channel.y
    lag1 = (y[:, 2:] * np.conj(y[:, 1:-1])).sum(2)
    lag2 = (y[:, 2:] * np.conj(y[:, :-2])).sum(2)
    block = 2 ** avg_log2
    count = lag1.shape[1] // block
    c1 = lag1[:, :count * block].reshape(channel.draws, count, block).sum(2)
    c2 = lag2[:, :count * block].reshape(channel.draws, count, block).sum(2)
    return spread_from_ratio(1.0 - np.abs(c2) ** 2 / np.abs(c1) ** 2)


# -----------------------------------------------------------------------------
# Firmware classes
# -----------------------------------------------------------------------------
# name, CAR_DET acc_log2, window_log2, CAR_LOCK threshold, tracking kp, ki, kr
CLASSES = (("fixed", 0, 4, 1024, (4, 6, 10)),
           ("moderate", 3, 6, 1536, (6, 8, 15)),
           ("high", 3, 7, 2048, (6, 8, 15)))


def hertz(mode, spread):
    return spread / 2 ** 16 * BASEBAND_RATE / (NU[mode] * 1.25)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draws", type=int, default=24)
    parser.add_argument("--symbols", type=int, default=700)
    parser.add_argument("--part", default="all")
    args = parser.parse_args()

    if args.part in ("all", "wander"):
        print("Open-loop angle RMS, spacings, two equal paths at 0 and 250 samples, 30 dB C/N")
        for mode, doppler in (("2k", 100.0), ("2k", 180.0), ("8k", 45.0)):
            channel = Channel(mode, 0.25, doppler, 30.0, (0, 250), 1500, 16, 1)
            for name, rms in wander(channel, (16, 64, 256)):
                print(f"  {mode} {doppler:5.0f} Hz  {name:16s} {rms:.4f}")

    if args.part in ("all", "readout"):
        print("Doppler readout, spread 2^-16, over blocks of 2^n symbols: mean, 5 % and 95 % points")
        cases = (("2k", 0.0, 30.0), ("2k", 0.0, 15.0), ("2k", 30.0, 30.0), ("2k", 45.0, 30.0),
                 ("2k", 100.0, 30.0), ("2k", 180.0, 30.0), ("8k", 10.0, 30.0), ("8k", 45.0, 30.0))
        for avg_log2 in (6, 8):
            for mode, doppler, cn_db in cases:
                channel = Channel(mode, 0.25, doppler, cn_db, (0, 250), 2100, 16, 2)
                spread = readout(channel, avg_log2)
                true = doppler * channel.period / BASEBAND_RATE * 2 ** 16
                low, high = np.percentile(spread, (5, 95))
                print(f"  n {avg_log2} {mode} {doppler:5.0f} Hz {cn_db:4.0f} dB  true {true:6.0f}"
                      f"  mean {spread.mean():6.0f}  5% {low:6.0f}  95% {high:6.0f}")

    if args.part in ("all", "hold"):
        print("Tracking hold over the draws: lost fraction, worst |f|, longest run over the"
              " invariant threshold, word RMS in spacings")
        cases = ((0, "2k", 551), (0, "2k", 734), (0, "8k", 734),
                 (1, "2k", 1835), (1, "2k", 2048), (1, "8k", 2048), (1, "2k", 3303),
                 (2, "2k", 1835), (2, "2k", 3303), (2, "8k", 3303))
        for index, mode, spread in cases:
            name, a, m, thr, gains = CLASSES[index]
            doppler = hertz(mode, spread)
            channel = Channel(mode, 0.25, doppler, 30.0, (0, 250), args.symbols, args.draws, 3)
            lost, peak, residual = hold(channel, a, m, thr, gains, 2 ** a + 40)
            limit = 2 * thr * 2.0 ** -16 * channel.nu / channel.period
            runs = periods_over(residual, limit)
            print(f"  {name:8s} {mode} spread {spread:4d} ({doppler:5.1f} Hz): lost {lost:5.1%}"
                  f" worst {peak.max():5.0f} of {thr} run {runs.max():3d} of N {invariant_count(m, a)}"
                  f" word RMS {residual.std():.4f}")

    if args.part in ("all", "step"):
        print("Carrier step of twice the invariant threshold at symbol 200: updates to the fall")
        for mode, doppler in (("2k", 0.0), ("2k", 100.0), ("2k", 180.0), ("8k", 45.0)):
            channel = Channel(mode, 0.25, doppler, 30.0, (0, 250), 500, 16, 4)
            for name, a, m, thr, gains in CLASSES[1:]:
                step = 4 * thr * 2.0 ** -16 * channel.nu / channel.period
                fall, _ = hold(channel, a, m, thr, gains, 40, step=step, step_at=200)
                print(f"  {name:8s} {mode} {doppler:5.0f} Hz: fall after {fall.min()} to {fall.max()}"
                      f" symbols, N {invariant_count(m, a)}")


if __name__ == "__main__":
    main()
