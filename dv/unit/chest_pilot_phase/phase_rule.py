# =============================================================================
# phase_rule.py : pilot phase flywheel, move and drop rule
# =============================================================================

import numpy as np

HISTORY_FULL = 7
STRONG_RATIO = 1.5
STRONG_GUARD = 0.005


def expected_flags(energy, breaks, phase_run=4):
    """Pilot phase state per output symbol t = s - 3 from the per-symbol
    offset powers, by the rule of the channel estimator datasheet (section
    4.2). breaks holds the symbols that carry a sequence break. Returns the
    flags per output symbol (pilot_phase_ok, est_valid, phase of t, symbol s
    classified inside a run), the status (ok, fail) at the start of every
    symbol, the final status, the symbols whose decision dropped or moved the
    phase, the longest run in symbols, the ratios of strong tests that lie
    within STRONG_GUARD of the threshold, and the ratio of every disagreeing
    winner's metric to the held phase's while the phase was held."""
    limit = max(phase_run, 1)
    history = []
    decided = ok = fail = moved = False
    phase = candidate = 0
    count = run = run_symbols = longest = 0
    mixed = False
    flags, status, drops, moves, close, ratios = [], [], [], [], [], []
    for s in range(len(energy)):
        status.append((ok, fail))
        if s in breaks:
            history = []
            decided = ok = fail = moved = mixed = False
            phase = candidate = count = run = run_symbols = 0
        classify = decided
        phase_now = (phase + 1) % 4
        if classify and ok:
            count = 1 if moved else min(count + 1, HISTORY_FULL)
        else:
            count = 0
        if s >= 3:
            flags.append((classify and ok, classify and ok and count == HISTORY_FULL,
                          (phase_now + 1) % 4 if classify else None, run > 0))
        history = [energy[s]] + history[:3]
        if len(history) < 4:
            continue
        metric = [sum(history[j][(h - j) % 4] for j in range(4)) for h in range(4)]
        winner = int(np.argmax(metric))
        predicted = (phase + 1) % 4
        moved = False
        if not decided:
            decided = ok = True
            phase = winner
            continue
        if winner == predicted:
            phase = predicted
            ok = True
            fail = False
            run = run_symbols = 0
            mixed = False
            continue
        if not ok:
            phase = winner
            continue
        ratio = metric[winner] / metric[predicted]
        ratios.append(ratio)
        if abs(ratio - STRONG_RATIO) < STRONG_GUARD:
            close.append(round(ratio, 3))
        continues = run == 0 or winner == (candidate + 1) % 4
        weight = 2 if continues and ratio >= STRONG_RATIO else 1
        run_symbols += 1
        longest = max(longest, run_symbols)
        if run + weight >= limit:
            if continues and not mixed:
                moves.append(s)
                moved = True
            else:
                drops.append(s)
                ok = False
                fail = True
            phase = winner
            run = run_symbols = 0
            mixed = False
        else:
            phase = predicted
            run += weight
            candidate = winner
            mixed = mixed or not continues
    return {"flags": flags, "status": status, "final": (ok, fail), "drops": drops,
            "moves": moves, "longest": longest, "close": close,
            "ratios": ratios}
