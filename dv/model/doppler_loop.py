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
# Closed carrier loop from acquisition through the hand-over
# -----------------------------------------------------------------------------
ACQ_GAINS = (2, 2, 5)
ACQ_WINDOW = 2
LOCK_COUNT = 24
RAMP_WAIT = 3
OFF = 15


def hold(channel, acc_log2, window_log2, threshold, gains, step=0.0, step_at=None):
    """Acquires with the reset acquisition set, hands over and tracks, as the
    tracking datasheet (sections 7.1, 7.2 and 7.8) describes, in floating point.

    Returns the first lock per draw (-1 without), whether lock fell after it,
    the residual word in spacings per symbol and the largest locked filter.
    A carrier step of `step` spacings from symbol `step_at` also returns the
    symbols from the step to the first fall of lock."""
    nu, ng = channel.nu, channel.ng
    draws, symbols = channel.draws, channel.symbols
    leak = 2.0 ** -acc_log2
    words = np.zeros((draws, symbols + 3))
    offset = np.zeros(symbols + 3)
    if step_at is not None:
        offset[step_at:] = step
    accumulated = np.zeros(draws, complex)
    ramp, integ, mean, detect = (np.zeros(draws) for _ in range(4))
    state = np.zeros(draws, int)  # 0 acquire, 1 settle, 2 locked
    count, settle, updates = (np.zeros(draws, int) for _ in range(3))
    first_lock = np.full(draws, -1)
    fell = np.zeros(draws, bool)
    fall = np.full(draws, -1)
    peak = np.zeros(draws)
    residual = np.zeros((draws, symbols))
    phase = np.zeros(draws)
    old = channel.y[:, 0]
    for s in range(1, symbols):
        rho_prev, rho = words[:, s - 1] + offset[s - 1], words[:, s] + offset[s]
        residual[:, s] = rho
        phase += (rho_prev * nu / 2 + rho * (ng + nu / 2)) / nu
        new = channel.y[:, s] * np.exp(2j * np.pi * phase)[:, None]
        product = (new * np.conj(old)).sum(1)
        old = new
        accumulated += (product - accumulated) * leak
        error_symbol = angle_turns(product) * 2 ** 16
        error_acc = angle_turns(accumulated) * 2 ** 16
        track = state > 0
        error = np.where(track & (acc_log2 > 0), error_acc, error_symbol)
        kp, ki, kr = (np.where(track, t, a) for t, a in zip(gains, ACQ_GAINS))
        live = updates >= RAMP_WAIT
        ramp += np.where(live & (kr < OFF), error * 2.0 ** -kr, 0.0)
        updates = np.where(live, updates, updates + 1)
        integ_next = integ + error * 2.0 ** -ki + ramp
        proportional = error * 2.0 ** -kp
        detect += (error - detect) * 2.0 ** -np.where(track, window_log2, ACQ_WINDOW)
        under = np.abs(detect) <= threshold

        acquire, settling, locked = state == 0, state == 1, state == 2
        handover = acquire & under & (count + 1 >= LOCK_COUNT)
        count = np.where(acquire & under & ~handover, count + 1, 0)
        next_state = state.copy()
        next_state[handover] = 1 if acc_log2 else 2
        back = (settling | locked) & ~under
        next_state[back] = 0
        updates[back] = 0
        done = settling & under & (settle + 1 >= 2 << acc_log2)
        next_state[done] = 2
        settle = np.where(settling & under & ~done, settle + 1, 0)
        fell |= locked & ~under
        if step_at is not None and s >= step_at:
            fall[(fall < 0) & locked & ~under] = s - step_at
        if acc_log2:
            integ = np.where(handover, mean + error_acc, integ_next)
            detect = np.where(handover, error_acc, detect)
            ramp = np.where(handover, 0.0, ramp)
            proportional = np.where(handover, 0.0, proportional)
        else:
            integ = integ_next
        first_lock = np.where((next_state == 2) & (first_lock < 0), s, first_lock)
        state = next_state
        peak = np.where(state == 2, np.maximum(peak, np.abs(detect)), peak)
        words[:, s + 2] = -(integ + proportional) * 2.0 ** -16
        mean += (integ - mean) * leak
    if step_at is not None:
        return fall
    return first_lock, fell, residual, peak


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
        print("Acquisition, hand-over and hold over the draws: draws that lost lock after the"
              " first, median first lock, worst locked |f|, worst locked residual in spacings"
              " against the invariant threshold and the longest run over it")
        cases = ((0, "2k", 551), (0, "2k", 734), (0, "8k", 734),
                 (1, "2k", 1835), (1, "2k", 2048), (1, "8k", 2048), (1, "2k", 3303),
                 (2, "2k", 1835), (2, "2k", 3303), (2, "8k", 3303))
        for index, mode, spread in cases:
            name, a, m, thr, gains = CLASSES[index]
            doppler = hertz(mode, spread)
            channel = Channel(mode, 0.25, doppler, 30.0, (0, 250), args.symbols, args.draws, 3)
            first, fell, residual, peak = hold(channel, a, m, thr, gains)
            limit = 2 * thr * 2.0 ** -16 * channel.nu / channel.period
            held = np.concatenate([residual[d, first[d]:] for d in range(channel.draws)
                                   if first[d] >= 0] or [np.zeros(1)])
            runs = max(periods_over(residual[d:d + 1, first[d]:], limit)[0]
                       for d in range(channel.draws) if first[d] >= 0)
            print(f"  {name:8s} {mode} spread {spread:4d} ({doppler:5.1f} Hz): lost {fell.sum():2d}"
                  f" of {channel.draws}, no lock {(first < 0).sum()}, first lock"
                  f" {int(np.median(first))}, worst {peak.max():5.0f} of {thr}, residual"
                  f" {np.abs(held).max():.4f} of {limit:.4f} run {runs} of N"
                  f" {invariant_count(m, a)}")

    if args.part in ("all", "step"):
        print("Carrier step of twice the invariant threshold at symbol 200: symbols to the fall")
        for mode, doppler in (("2k", 0.0), ("2k", 100.0), ("2k", 180.0), ("8k", 45.0)):
            channel = Channel(mode, 0.25, doppler, 30.0, (0, 250), 500, 16, 4)
            for name, a, m, thr, gains in CLASSES[1:]:
                step = 4 * thr * 2.0 ** -16 * channel.nu / channel.period
                fall = hold(channel, a, m, thr, gains, step=step, step_at=200)
                print(f"  {name:8s} {mode} {doppler:5.0f} Hz: fall after {fall.min()} to {fall.max()}"
                      f" symbols, N {invariant_count(m, a)}")


if __name__ == "__main__":
    main()
