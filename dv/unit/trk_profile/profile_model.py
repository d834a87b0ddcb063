# =============================================================================
# profile_model.py : profile scan, extent hold and read-range anchor
# =============================================================================
"""Model of the impulse-response profile of the tracking datasheet, sections
6.3 (with the level raised in 3 dB steps by a rising peak), 6.4 (with the
window extent) and 6.6 and the jump test of section 7.1, in thirds of a
sample."""

import numpy as np

NU = {0: 2048, 1: 8192}
GUARD_DIV = {0: 32, 1: 16, 2: 8, 3: 4}
NEAR = 6
LOBE = 6
FIT_MARGIN = 6
MAX_COUNT = 255
MAX_AGE = 255
LEVEL_STEPS = 8


class ProfileModel:
    def __init__(self, mode, guard, level, hold, max_step, forget):
        self.nu = NU[mode]
        self.ng = self.nu // GUARD_DIV[guard]
        self.level = level
        self.hold = hold
        self.max_step = max_step
        self.forget = forget
        self.pre = (self.nu >> 1) - ((3 * self.ng) >> 1)
        self.clear()

    def clear(self):
        self.peak = 0
        self.held = None            # first, last, W
        self.ages = [0, 0]
        self.window = None          # window first and last, in the frame of held
        self.window_ages = [0, 0]
        self.gathered = 0
        self.anchor = None          # range start, in the frame of the held edges
        self.absent = 0
        self.guard_fit = 0

    def moved(self, value, shift):
        delta = (shift - self.held[2]) % self.nu
        if delta >= self.nu // 2:
            delta -= self.nu
        return value + 3 * delta

    def range_start(self, shift):
        return 0 if self.anchor is None else self.moved(self.anchor, shift)

    def positions(self, points, shift, start):
        centred = (2 * np.arange(points) + 3 * shift - ((3 * self.ng) >> 1) + (self.nu >> 1))
        return ((centred - start) % self.nu) + start

    def hold_edges(self, first, last, shift, start):
        if self.held is None or self.hold == 0:
            self.ages = [0, 0]
            return first, last
        edges = []
        for index, (own, kept) in enumerate(((first, self.moved(self.held[0], shift)),
                                             (last, self.moved(self.held[1], shift)))):
            sign = 1 if index == 0 else -1
            inside = start <= kept <= start + self.nu - 1
            if not inside or sign * (own - kept) <= NEAR:
                self.ages[index] = 0
                edges.append(own)
            elif self.ages[index] < self.hold:
                self.ages[index] += 1
                edges.append(kept)
            else:
                edges.append(own - sign * ((sign * (own - kept)) // 2))
        return edges[0], edges[1]

    def window_edges(self, first, last, shift, start):
        """Window extent: the union with the moved window edges while it fits
        the guard span, both moved edges lie in the read range and each kept
        edge is younger than forget"""
        low = self.pre
        high = (self.nu >> 1) + ((3 * self.ng) >> 1)
        if self.window is None:
            self.window_ages = [0, 0]
            return first, last
        moved_first = self.moved(self.window[0], shift)
        moved_last = self.moved(self.window[1], shift)
        fits = (start <= moved_first and moved_last <= start + self.nu - 1 and
                moved_first >= low and moved_last <= high and first >= low and last <= high)
        edges = []
        for index, (chosen, kept) in enumerate(((first, moved_first), (last, moved_last))):
            sign = 1 if index == 0 else -1
            if fits and sign * (chosen - kept) > NEAR and self.window_ages[index] < self.forget:
                self.window_ages[index] = min(MAX_AGE, self.window_ages[index] + 1)
                edges.append(kept)
            else:
                self.window_ages[index] = 0
                edges.append(chosen)
        return edges[0], edges[1]

    def decide_anchor(self, first, last, own_first, start):
        clear = start + LOBE <= first <= start + self.nu - 1 - LOBE
        if self.anchor is None:
            if clear:
                self.anchor = first - self.pre
                self.absent = 0
            return
        path = start + self.pre
        absent = own_first > path + NEAR
        if clear and first < path:
            self.anchor = first - self.pre
            self.absent = 0
        elif absent and clear and self.absent + 1 >= self.forget:
            self.anchor = first - self.pre
            self.absent = 0
        else:
            if last > start + self.nu - 1 - LOBE:
                self.anchor = last - (self.nu - 1 - LOBE)
            else:
                self.anchor = start
            self.absent = min(MAX_COUNT, self.absent + 1) if absent else 0

    def profile(self, re, im, shift, hold_in=False, accept=True):
        """One profile. Returns usable, jump, fits, error, centre, span and
        the range start that placed its taps."""
        power = np.minimum(np.asarray(re, np.int64) ** 2 + np.asarray(im, np.int64) ** 2,
                           2 ** 32 - 1)
        start = self.range_start(shift)
        place = self.positions(len(power), shift, start)
        threshold = (self.peak * self.level) >> 8
        own_peak = int(power.max())
        step = 0
        for candidate in range(1, LEVEL_STEPS):
            if self.peak > 0 and own_peak >= self.peak << candidate:
                step = candidate
        above = (power >> step) >= threshold
        usable = self.peak > 0 and bool(np.any(above)) and not hold_in
        if not hold_in:
            self.peak = int(power.max())
        result = dict(usable=0, jump=0, fits=None, error=None, centre=None, span=None,
                      start=start, guard_fit=self.guard_fit)
        if not (usable and accept):
            # The fit flag of an unusable profile follows the last edges
            # chosen, which the datapath keeps
            result["fits"] = None
            return result
        own_first = int(place[above].min())
        own_last = int(place[above].max())
        # guard span fit of the profile's own edges, gathering profiles included
        self.guard_fit = int(own_first >= self.pre - FIT_MARGIN and
                             own_last <= (self.nu >> 1) + ((3 * self.ng) >> 1) + FIT_MARGIN)
        result["guard_fit"] = self.guard_fit
        first, last = self.hold_edges(own_first, own_last, shift, start)
        window_first, window_last = self.window_edges(first, last, shift, start)
        self.gathered += 1
        if self.gathered >= self.hold:
            self.decide_anchor(first, last, own_first, start)
        self.held = (first, last, shift)
        self.window = (window_first, window_last)
        misfit = first < self.pre or last > (self.nu >> 1) + ((3 * self.ng) >> 1)
        result["fits"] = int(not misfit)
        result["first"] = first
        result["last"] = last
        if self.gathered < self.hold:
            return result
        far = abs(window_first + window_last - self.nu) > 6 * self.max_step + 3
        result["usable"] = 1
        result["jump"] = int(misfit and far)
        result["error"] = ((window_first + window_last - self.nu) * 43691 + 2 ** 13) >> 14
        result["centre"] = ((window_first + window_last + 3 * self.ng - self.nu) * 10923 +
                            2 ** 15) >> 16
        result["span"] = ((window_last - window_first) * 21845 + 2 ** 15) >> 16
        return result
