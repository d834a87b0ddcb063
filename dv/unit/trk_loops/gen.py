#!/usr/bin/env python3
# =============================================================================
# gen.py : carrier and sampling loop scenario with its closed-loop model
# =============================================================================
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing"))
import ofdm  # noqa: E402

MODE = 0
GUARD = 3
SYMBOLS = 230
CELL_UNIT = 4096
SNR_DB = 20.0
# Offsets seen by the receiver. The carrier offset is in spacings, the
# sampling offset a relative rate (receiver clock slow for a positive value).
CARRIER_OFFSET = 3.0 + 0.0287
SAMPLING_OFFSET = 37e-6
RAMP_START = 160
CARRIER_RAMP = 2.0e-4          # spacings per symbol, tuner drift
SAMPLING_RAMP = 0.08e-6        # per symbol
# Acquisition leaves a fractional residual that the carrier loop must remove
FRAC_WORD = -int(round((CARRIER_OFFSET - 3.0 - 0.0093) * 65536))
INT_WORD = -3 * 65536
INT_WINDOW = 2
# Gain shifts (acq kp, ki, kr, trk kp, ki, kr), threshold, count
CAR_CFG = (2, 2, 5, 4, 5, 10, 1024, 24)
SAM_CFG = (2, 2, 15, 3, 4, 15, 512, 8)
# Timing gain shifts (acq kp, ki, trk kp, ki), threshold, count
TIM_CFG = (1, 15, 2, 15, 16, 8)
# From this window on, profiles of a path 150 samples into the window make
# the timing loop move the window earlier. The moves must not reach the
# carrier or sampling error, so the words still follow the model, which has
# no window moves at all.
PROFILE_START = 30
PROFILE_DELAY = 150.0
PROFILE_POINTS = 1024
# Windows whose pilots carry noise alone, as (first, count), or None. The
# loops hold from the second pass without signal until two passes in a row
# carry it again.
FADE = None
HOLD_PASSES = 2
RESUME_PASSES = 2


class Loop:
    """PI filter and lock detector as the tracking datasheet specifies."""

    LIMIT = 2 ** 31 - 1
    RAMP_LIMIT = 2 ** 30 - 1
    RAMP_WAIT = 3
    # Detector filter shifts before and after lock
    ACQ_FILTER = 2
    LOCKED_FILTER = 4

    def __init__(self, cfg):
        (self.acq_kp, self.acq_ki, self.acq_kr, self.trk_kp, self.trk_ki, self.trk_kr,
         self.thr, self.count_max) = cfg
        self.updates = 0
        self.ramp = 0
        self.integ = 0
        self.out = 0
        self.filt = 0
        self.count = 0
        self.lock = False

    @staticmethod
    def scaled(error, shift):
        return 0 if shift == 15 else (error << 8) >> shift

    @staticmethod
    def clamp(value, limit=LIMIT):
        return max(-limit, min(limit, value))

    def update(self, error):
        if self.lock:
            kp, ki, kr = self.trk_kp, self.trk_ki, self.trk_kr
        else:
            kp, ki, kr = self.acq_kp, self.acq_ki, self.acq_kr
        # The ramp term sits out the first updates after a start
        if self.updates < self.RAMP_WAIT:
            self.updates += 1
        else:
            self.ramp = self.clamp(self.ramp + self.scaled(error, kr), self.RAMP_LIMIT)
        self.integ = self.clamp(self.integ + self.scaled(error, ki) + self.ramp)
        self.out = self.clamp(self.integ + self.scaled(error, kp)) >> 8
        self.filt += (error - self.filt) >> (self.LOCKED_FILTER if self.lock else self.ACQ_FILTER)
        under = abs(self.filt) <= self.thr
        if self.lock and not under:
            # The ramp term sits out the updates after a fall of lock too
            self.updates = 0
        if self.lock or not under:
            self.count = 0
            self.lock = self.lock and under
        elif self.count + 1 >= self.count_max:
            self.count = 0
            self.lock = True
        else:
            self.count += 1


    def hold(self):
        self.lock = False
        self.count = 0


def turns16(angle):
    value = int(np.round(angle / (2 * np.pi) * 65536.0))
    return ((value + 32768) % 65536) - 32768


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(11)
    nu = ofdm.NU[MODE]
    ng = nu // ofdm.GUARD_DIV[GUARD]
    centre = (ofdm.K[MODE] - 1) // 2
    pilots = ofdm.continual_pilots(MODE)
    centred = pilots - centre
    channel = (rng.standard_normal(len(pilots)) + 1j * rng.standard_normal(len(pilots))) / np.sqrt(2)
    channel = 0.5 * channel + 0.85 * np.exp(1j * rng.uniform(-np.pi, np.pi))
    amplitude = CELL_UNIT * ofdm.PILOT_BOOST
    sigma = CELL_UNIT * 10 ** (-SNR_DB / 20) / np.sqrt(2)
    noise = sigma * (rng.standard_normal((SYMBOLS, len(pilots))) +
                     1j * rng.standard_normal((SYMBOLS, len(pilots))))
    carrier = np.full(SYMBOLS, CARRIER_OFFSET)
    sampling = np.full(SYMBOLS, SAMPLING_OFFSET)
    gain = np.ones(SYMBOLS)
    if FADE is not None:
        gain[FADE[0]:FADE[0] + FADE[1]] = 0.0
    ramp = np.arange(SYMBOLS) - RAMP_START
    carrier[RAMP_START:] += CARRIER_RAMP * ramp[RAMP_START:]
    sampling[RAMP_START:] += SAMPLING_RAMP * ramp[RAMP_START:]

    # Closed loop: window s uses the words sent at the end of window s - 1,
    # the pass of s is taken when s - 1 was windowed after the integer word
    upper = centred > 0
    lower = centred < 0
    distance = np.mean(centred[upper]) - np.mean(centred[lower])
    inverse = int(2 ** 24 / distance)
    car = Loop(CAR_CFG)
    sam = Loop(SAM_CFG)
    nco = [0] * (SYMBOLS + 2)
    sfo = [0] * (SYMBOLS + 2)
    for s in range(1, SYMBOLS + 2):
        nco[s] = FRAC_WORD if s <= INT_WINDOW else FRAC_WORD + INT_WORD
    first_pass = INT_WINDOW + 2
    phase = 0.0
    delay = 0.0
    previous = None
    locks = []
    rows = []
    held = False
    misses = 0
    resumes = 0
    for s in range(SYMBOLS):
        residual = carrier[s] + nco[s] / 65536.0
        rate = sampling[s] - sfo[s] / 2.0 ** 24
        if s > 0:
            phase += 2 * np.pi / nu * (nu / 2 * last_residual + (ng + nu / 2) * residual)
            delay += nu / 2 * last_rate + (ng + nu / 2) * rate
        last_residual, last_rate = residual, rate
        values = gain[s] * amplitude * channel * np.exp(1j * (phase + 2 * np.pi * centred * delay / nu)) + noise[s]
        bins = np.round(values.real) + 1j * np.round(values.imag)
        update = False
        if previous is not None and s >= first_pass:
            if gain[s] == 0.0 or gain[s - 1] == 0.0:
                resumes = 0
                if misses + 1 >= HOLD_PASSES:
                    held = True
                    car.hold()
                    sam.hold()
                else:
                    misses += 1
            else:
                misses = 0
                if held:
                    resumes += 1
                    if resumes >= RESUME_PASSES:
                        held = False
                        resumes = 0
                else:
                    update = True
        if not update and previous is not None and s >= first_pass:
            nco[s + 2] = nco[s + 1]
            sfo[s + 2] = sfo[s + 1]
        if update:
            products = bins * np.conj(previous)
            car.update(turns16(np.angle(np.sum(products))))
            step = (turns16(np.angle(np.sum(products[upper]))) -
                    turns16(np.angle(np.sum(products[lower]))) + 32768) % 65536 - 32768
            sam.update((step * inverse + 2 ** 15) >> 16)
            nco[s + 2] = max(-(2 ** 23 - 1), min(2 ** 23 - 1, FRAC_WORD + INT_WORD - car.out))
            sfo[s + 2] = max(-32767, min(32767, sam.out))
        previous = bins
        locks.append((int(car.lock), int(sam.lock)))
        # The lock bits seen at a window start follow the pass before it
        lock_seen = locks[s - 1] if s > 0 else (0, 0)
        rows.append((s, nco[s], sfo[s], lock_seen[0], lock_seen[1],
                     int(round(-carrier[s] * 65536)), int(round(sampling[s] * 2 ** 24)),
                     int(gain[s])))

    with open(os.path.join(outdir, "scenario.txt"), "w") as handle:
        handle.write(f"{MODE} {GUARD} {SYMBOLS} {len(pilots)} {INT_WINDOW} {FRAC_WORD} {INT_WORD}\n")
        handle.write(" ".join(str(v) for v in CAR_CFG) + "\n")
        handle.write(" ".join(str(v) for v in SAM_CFG) + "\n")
        for s in range(SYMBOLS):
            handle.write(f"{carrier[s]:.12e} {sampling[s]:.12e} {gain[s]:.1f}\n")
        for index, p in enumerate(pilots):
            handle.write(f"{p} {amplitude * channel[index].real:.9f} {amplitude * channel[index].imag:.9f}\n")
        for s in range(SYMBOLS):
            for index in range(len(pilots)):
                handle.write(f"{noise[s, index].real:.9f} {noise[s, index].imag:.9f}\n")
    k = np.arange(0, ofdm.K[MODE], 3)
    grid = np.zeros(PROFILE_POINTS, dtype=complex)
    grid[:len(k)] = np.exp(-2j * np.pi * (k - centre) * PROFILE_DELAY / nu)
    taps = np.fft.ifft(grid)
    taps *= 6000.0 / np.max(np.abs(taps))
    with open(os.path.join(outdir, "profile.txt"), "w") as handle:
        handle.write(f"{PROFILE_START} {PROFILE_POINTS} " + " ".join(str(v) for v in TIM_CFG) + "\n")
        for tap in taps:
            handle.write(f"{int(np.round(tap.real))} {int(np.round(tap.imag))}\n")
    with open(os.path.join(outdir, "model.txt"), "w") as handle:
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")


if __name__ == "__main__":
    main()
