# =============================================================================
# viterbi.py : soft-decision Viterbi decoder for the 171/133 code
# =============================================================================

import numpy as np

from .common import PUNCTURE

STATES = 64
G1 = 0o171
G2 = 0o133


def _parity(value):
    return bin(value).count("1") & 1


# -----------------------------------------------------------------------------
# Trellis
# -----------------------------------------------------------------------------
# A state holds the last six inputs, the newest in bit 5. For destination d the
# input is d >> 5 and the two predecessors differ only in the oldest bit.
PREDECESSOR = np.zeros((STATES, 2), dtype=np.int64)
SIGN = np.zeros((2, STATES, 2), dtype=np.float64)
for _dest in range(STATES):
    for _oldest in range(2):
        _source = ((_dest & 31) << 1) | _oldest
        _register = ((_dest >> 5) << 6) | _source
        PREDECESSOR[_dest, _oldest] = _source
        SIGN[0, _dest, _oldest] = 2 * _parity(_register & G1) - 1
        SIGN[1, _dest, _oldest] = 2 * _parity(_register & G2) - 1


# -----------------------------------------------------------------------------
# Depuncturing
# -----------------------------------------------------------------------------
def depuncture(serial, rate):
    x_row, y_row = PUNCTURE[rate]
    period = len(x_row)
    per_period = sum(x_row) + sum(y_row)
    periods = len(serial) // per_period
    serial = np.asarray(serial, dtype=np.float64)[:periods * per_period].reshape(periods, per_period)
    pairs = np.zeros((periods, period, 2))
    erasures = np.ones((periods, period, 2), dtype=bool)
    column = 0
    for step in range(period):
        for row, sent in enumerate((x_row[step], y_row[step])):
            if sent:
                pairs[:, step, row] = serial[:, column]
                erasures[:, step, row] = False
                column += 1
    return pairs.reshape(-1, 2), erasures.reshape(-1, 2)


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
def viterbi_decode(pairs, erasures=None, start_state=0, chunk=65536):
    # Soft values are positive for bit 1, erased values count as zero.
    pairs = np.asarray(pairs, dtype=np.float64)
    if erasures is not None:
        pairs = np.where(np.asarray(erasures, dtype=bool), 0.0, pairs)
    steps = pairs.shape[0]

    metric = np.full(STATES, -1e9)
    if start_state is None:
        metric[:] = 0.0
    else:
        metric[start_state] = 0.0
    decisions = np.zeros((steps, STATES), dtype=np.uint8)
    source0 = PREDECESSOR[:, 0]
    source1 = PREDECESSOR[:, 1]

    for base in range(0, steps, chunk):
        block = pairs[base:base + chunk]
        branch = (block[:, 0, None, None] * SIGN[0][None] +
                  block[:, 1, None, None] * SIGN[1][None])
        branch0 = np.ascontiguousarray(branch[:, :, 0])
        branch1 = np.ascontiguousarray(branch[:, :, 1])
        for offset in range(block.shape[0]):
            candidate0 = metric[source0] + branch0[offset]
            candidate1 = metric[source1] + branch1[offset]
            choose = candidate1 > candidate0
            metric = np.where(choose, candidate1, candidate0)
            decisions[base + offset] = choose
        metric -= metric.max()

    # Traceback from the best final state
    state = int(np.argmax(metric))
    decoded = np.zeros(steps, dtype=np.uint8)
    for step in range(steps - 1, -1, -1):
        decoded[step] = state >> 5
        state = ((state & 31) << 1) | int(decisions[step, state])
    return decoded
