#!/usr/bin/env python3
# =============================================================================
# fading_check.py : block against the model's fading decode on one capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import numpy as np  # noqa: E402

from model import rx, tx  # noqa: E402
from model.common import CELL_UNIT, CODEWORD_BYTES  # noqa: E402

# Limits of the verification specification, section on fading
FLAGGED_LIMIT = {"qpsk": 0.01, "16qam": 0.01, "64qam": 0.02}
FAST_FLAGGED_LIMIT = 0.02
FAST_DOPPLER_HZ = 180.0
BIT_ERROR_FACTOR = 2.0
BIT_ERROR_FLOOR = 1.0e-5

TUNER_CENTRE = 0x800
TUNER_DB_PER_LSB = 1.0 / 16.0
LOCATE_SPAN = 64
LOCATE_PIECE = 256
MATCH_LEVEL = 0.5
TAIL_BITS = 128
UNCOVERED_FRACTION = 0.05
BURST_GAP = 2
BURSTS_SHOWN = 40
MER_GROUP = 16
PACKET_BITS = CODEWORD_BYTES * 8
WINDOW_TOLERANCE = 1.0
MARK_FIELDS = 10


# -----------------------------------------------------------------------------
# Records of the run
# -----------------------------------------------------------------------------
def read_boundary(path, nu):
    """Windows of the W stream in order, each (seq, samples), the estimated
    symbols of the E stream, each (window, y, h, est_valid), and the
    equalized symbols of the Q stream, each (window, z, csi), window being
    the index of the latest window of the same seq. Marks of o_lock are
    (label, symbol, number of windows opened before it)."""
    windows, estimated, equalized, marks = [], [], [], []
    latest = {}
    window = cells = estimate = None
    with open(path) as handle:
        for line in handle:
            tag = line[0]
            if tag == "F":
                window = cells = estimate = None
                continue
            if tag == "M":
                fields = line.split()
                marks.append((fields[1], float(fields[2]), len(windows)))
                continue
            if tag == "E":
                fields = line.split()
                if fields[1] == "1":
                    estimate = [latest.get(int(fields[7])), [], [], int(fields[8])]
                    estimated.append(estimate)
                if estimate is not None:
                    estimate[1].append(complex(int(fields[3]), int(fields[4])))
                    estimate[2].append(complex(int(fields[5]), int(fields[6])))
                continue
            if tag == "W":
                fields = line.split()
                if fields[1] == "1":
                    window = [int(fields[4]), []]
                    windows.append(window)
                    latest[window[0]] = len(windows) - 1
                if window is not None:
                    window[1].append(complex(int(fields[2]), int(fields[3])))
            elif tag == "Q":
                fields = line.split()
                if fields[1] == "1":
                    cells = [latest.get(int(fields[5])), [], []]
                    equalized.append(cells)
                if cells is not None:
                    cells[1].append(complex(int(fields[2]), int(fields[3])))
                    cells[2].append(int(fields[4]))
    windows = [(seq, np.array(samples)) if len(samples) == nu else (seq, None)
               for seq, samples in windows]
    return windows, estimated, equalized, marks


def read_fading(path):
    marks, spans, errors, gains, clipped = [], [], [], [], None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "gain":
                if fields[2].isdigit():
                    gains.append((int(fields[1]), int(fields[2])))
            elif fields[0] in ("rise", "fall", "end"):
                marks.append((fields[0], float(fields[1])) + tuple(int(x) for x in fields[2:]))
            elif fields[0] == "span":
                spans.append((int(fields[1]), int(fields[2])))
            elif fields[0] == "error":
                errors.append(int(fields[1]))
            elif fields[0] == "clipped":
                clipped = int(fields[1])
    if not marks or marks[-1][0] != "end":
        raise RuntimeError("fading.txt holds no end mark")
    if any(len(mark) != MARK_FIELDS for mark in marks):
        raise RuntimeError(f"a mark of fading.txt does not hold {MARK_FIELDS} fields")
    return marks, spans, np.array(errors, dtype=np.int64), gains, clipped


def undo_tuner(samples, gains):
    """ADC words divided by the tuner gain in use at each, the gain word
    giving 1/16 dB per LSB about its centre. Sample n takes the word of the
    last change recorded after n + 1 samples or fewer."""
    level = np.ones(samples.size)
    for (start, word), (end, _) in zip(gains, gains[1:] + [(samples.size + 1, 0)]):
        gain = 10 ** ((word - TUNER_CENTRE) * TUNER_DB_PER_LSB / 20)
        level[max(start - 1, 0):max(end - 1, 0)] = gain
    return (samples - samples.mean()) / level + samples.mean()


def lock_periods(marks):
    """(start mark, end mark) of every period with o_lock high."""
    periods = []
    opened = None
    for mark in marks:
        if mark[0] == "rise":
            opened = mark
        elif opened is not None:
            periods.append((opened, mark))
            opened = None
    return periods


def checked_segments(spans, start, end):
    """Bit positions [a, b) that the bit checker compared between two marks,
    from the alignment index and position each mark holds."""
    span_from, position_from = start[6], start[7]
    span_to, position_to = end[6], end[7]
    if span_to < 0:
        return []
    if span_from < 0:
        span_from, position_from = 0, spans[0][0]
    segments = []
    for span in range(span_from, span_to + 1):
        first = position_from if span == span_from else spans[span][0]
        last = position_to if span == span_to else spans[span][1]
        if last > first:
            segments.append((first, last))
    return segments


# -----------------------------------------------------------------------------
# Window positions
# -----------------------------------------------------------------------------
def locate(baseband, window, guess):
    """Start of a window in the float baseband and its normalized match."""
    if guess is None:
        size = 1 << int(np.ceil(np.log2(baseband.size + window.size)))
        score = np.abs(np.fft.ifft(np.fft.fft(baseband, size)
                                   * np.conj(np.fft.fft(window, size))))[:baseband.size - window.size]
        start = int(np.argmax(score))
        piece = window
    else:
        piece = window[:LOCATE_PIECE]
        first = max(0, guess - LOCATE_SPAN)
        last = min(baseband.size - piece.size, guess + LOCATE_SPAN)
        if last < first:
            return None, 0.0
        segment = baseband[first:last + piece.size]
        score = np.abs(np.correlate(segment, piece, mode="valid"))
        start = first + int(np.argmax(score))
    reference = baseband[start:start + piece.size]
    match = abs(np.vdot(reference, piece)) / max(
        np.linalg.norm(reference) * np.linalg.norm(piece), 1e-30)
    return start, match


def window_starts(baseband, windows, period, ng, lead, placed=None):
    """Transmitted symbol and start of every whole window, the first window
    of a symbol kept. Given a dict, placed takes the start of every window
    located, by its order."""
    starts, symbol_of = {}, {}
    previous = None
    for order, (_, samples) in enumerate(windows):
        if samples is None:
            continue
        start, match = (None, 0.0) if previous is None else locate(baseband, samples,
                                                                   previous + period)
        if match < MATCH_LEVEL:
            start, match = locate(baseband, samples, None)
        if match < MATCH_LEVEL:
            continue
        previous = start
        if placed is not None:
            placed[order] = start
        symbol = int(round((start - ng - lead) / period))
        symbol_of[order] = symbol
        starts.setdefault(symbol, start)
    return starts, symbol_of


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def bursts(symbols, block, model):
    """Runs of symbols with block bit errors, gaps of up to BURST_GAP joined."""
    runs = []
    for symbol in np.flatnonzero(block):
        if runs and symbol - runs[-1][1] <= BURST_GAP + 1:
            runs[-1][1] = symbol
        else:
            runs.append([symbol, symbol])
    return [(symbols[a], symbols[b], int(block[a:b + 1].sum()), int(model[a:b + 1].sum()))
            for a, b in runs]


def check_windows(name, marks, windows, placed, paths, period, ng, lead):
    """Failures for every window opened while o_lock was high that is not
    located or holds a path outside its guard span. A path of delay d lies
    at d - o in the frame of a window o samples after the end of the guard,
    and is free of intersymbol interference from 0 to Ng."""
    failures = []
    for start, end in lock_periods(marks):
        outside = unplaced = 0
        first = last = None
        for order in range(start[2], end[2]):
            # The last window of the record is cut short by the end of the run
            if windows[order][1] is None and order == len(windows) - 1 and end[0] == "end":
                continue
            if windows[order][1] is None or order not in placed:
                unplaced += 1
                continue
            offset = placed[order] - lead - ng
            offset -= round(offset / period) * period
            positions = [delay - offset for delay in paths]
            first = min(positions) if first is None else min(first, min(positions))
            last = max(positions) if last is None else max(last, max(positions))
            if min(positions) < -WINDOW_TOLERANCE or max(positions) > ng + WINDOW_TOLERANCE:
                outside += 1
        count = end[2] - start[2]
        span = "none" if first is None else f"{first:.1f} to {last:.1f}"
        print(f"METRIC {name} lock_windows {start[1]:.1f} to {end[1]:.1f} windows {count} "
              f"outside {outside} unplaced {unplaced}, paths {span} in the window frame, "
              f"guard {ng}")
        if outside or unplaced:
            failures.append(f"{outside} of {count} windows while locked from symbol "
                            f"{start[1]:.1f} to {end[1]:.1f} hold a path outside the guard span, "
                            f"{unplaced} not located")
    return failures


def check(outdir, name, doppler_hz, reported, run_limit=None, paths=None):
    failures = []
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    flagged_limit = None
    if not reported:
        flagged_limit = FAST_FLAGGED_LIMIT if doppler_hz >= FAST_DOPPLER_HZ else \
            FLAGGED_LIMIT[config.constellation]
    receiver = rx.make_receiver(sidecar)
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    lead = sidecar.get("lead_samples", 0) or 0
    marks, spans, block_errors, gains, clipped = read_fading(os.path.join(outdir, "fading.txt"))
    windows, estimated, equalized, window_marks = read_boundary(
        os.path.join(outdir, "boundary.txt"), nu)

    # The block's windows in the model's baseband
    baseband = rx.if_to_baseband(samples, config.bandwidth)
    placed = {}
    starts, symbol_of = window_starts(baseband, windows, period, ng, lead, placed)
    whole = sum(1 for _, w in windows if w is not None)
    if len(starts) < 8:
        raise RuntimeError(f"{len(starts)} of {whole} block windows located in the capture")
    moves = np.array([starts[s] - (lead + s * period + ng) for s in sorted(starts)])
    print(f"METRIC {name} model_windows {len(starts)} of {whole} located, offsets "
          f"{moves.min()} to {moves.max()} samples, {np.count_nonzero(np.diff(moves))} moves")

    if paths is not None:
        if not lock_periods(window_marks) and not reported:
            failures.append("no lock period marked in the boundary record")
        failures += check_windows(name, window_marks, windows, placed, paths, period, ng, lead)

    # Model decode at those windows, with the tuner's steps undone
    print(f"METRIC {name} tuner_steps {max(len(gains) - 1, 0)}")
    result = rx.decode_at_windows(receiver, undo_tuner(samples, gains), starts, lead)
    decoded = result["decoded_bits"]
    first_bit = result["first_bit"]
    sent = tx.build_cells(config, int(result["symbols"][-1]) + 1)["bits"]
    decoded_length = min(decoded.size - TAIL_BITS, sent.size - first_bit)
    wrong = np.zeros(sent.size, dtype=bool)
    known = np.zeros(sent.size, dtype=bool)
    wrong[first_bit:first_bit + decoded_length] = \
        decoded[:decoded_length] != sent[first_bit:first_bit + decoded_length]
    known[first_bit:first_bit + decoded_length] = True
    print(f"METRIC {name} model_extent {result['extent'][0]} to {result['extent'][1]} samples, "
          f"set {result['interp_set']}, carrier offset {result['carrier_offset']:+.4f} spacings")

    # Model packets, placed in the stream by sequence number
    placed = place_packets(result["packets"])
    model_flagged = sum(1 for _, error in placed if error)
    print(f"METRIC {name} model_packets {len(placed)} flagged {model_flagged}, bit_errors "
          f"{int(np.count_nonzero(wrong))} of {decoded_length} over its own decode")

    # Every lock period against its limits
    info_bits = config.info_bits_per_symbol
    total_bits = total_block = total_model = total_covered = 0
    model_locked_packets = model_locked_flagged = 0
    periods = lock_periods(marks)
    if not periods and not reported:
        failures.append("no lock period recorded")
    for start, end in periods:
        delivered, flagged = end[2] - start[2], end[3] - start[3]
        period_errors = end[5] - start[5]
        lost = end[8] - start[8]
        segments = checked_segments(spans, start, end)
        length = sum(b - a for a, b in segments)
        if length != end[4] - start[4]:
            raise RuntimeError(f"period from symbol {start[1]:.1f}: {length} bits in the spans, "
                               f"{end[4] - start[4]} counted by the bit checker")
        # Bits that the model decoded too, the last few of a run excepted
        covered = [(max(a, first_bit), min(b, first_bit + decoded_length)) for a, b in segments]
        covered = [(a, b) for a, b in covered if b > a]
        checked = sum(b - a for a, b in covered)
        if length - checked > UNCOVERED_FRACTION * max(length, 1):
            raise RuntimeError(f"period from symbol {start[1]:.1f}: {length - checked} of "
                               f"{length} bits checked by the block lie outside the model's decode")
        errors = sum(int(np.count_nonzero((block_errors >= a) & (block_errors < b)))
                     for a, b in covered)
        model = sum(int(np.count_nonzero(wrong[a:b])) for a, b in covered)
        low = min((a for a, _ in segments), default=0) // PACKET_BITS
        high = max((b for _, b in segments), default=0) // PACKET_BITS
        model_packets = [error for number, error in placed if low <= number < high]
        # Errors on bits past the model's decode count against the block too
        bit_limit = BIT_ERROR_FACTOR * model + BIT_ERROR_FLOOR * length
        fraction = flagged / delivered if delivered else 0.0
        print(f"METRIC {name} lock_period {start[1]:.1f} to {end[1]:.1f} packets {delivered} "
              f"flagged {flagged} ({100 * fraction:.2f} %) model_flagged "
              f"{sum(model_packets)} of {len(model_packets)}, bit_errors {period_errors} of "
              f"{length} model {model} limit {bit_limit:.1f} ({errors} of {checked} on the "
              f"model's bits, {length - checked} bits past the model), lost {lost}")
        if lost:
            failures.append(f"{lost} packets lost while locked from symbol {start[1]:.1f} to "
                            f"{end[1]:.1f}")
        if flagged_limit is not None:
            if fraction > flagged_limit:
                failures.append(f"{flagged} of {delivered} packets flagged while locked from "
                                f"symbol {start[1]:.1f} to {end[1]:.1f}, limit "
                                f"{100 * flagged_limit:.0f} %")
            if period_errors > bit_limit:
                failures.append(f"{period_errors} of {length} decoded bits wrong while locked "
                                f"from symbol {start[1]:.1f} to {end[1]:.1f}, the model has "
                                f"{model}, limit {bit_limit:.1f}")
        total_bits += length
        total_block += period_errors
        total_model += model
        total_covered += checked
        model_locked_packets += len(model_packets)
        model_locked_flagged += sum(model_packets)
    final = marks[-1]
    print(f"METRIC {name} baseline model flagged {model_locked_flagged} of "
          f"{model_locked_packets} packets, bit_errors {total_model} of {total_covered} while "
          f"locked")
    print(f"METRIC {name} block flagged {final[3]} of {final[2]} packets, bit_errors "
          f"{total_block} of {total_bits} while locked ({final[5]} of {final[4]} in all), "
          f"lost {final[8]} while locked and {final[9]} while not, ADC clipped {clipped}")
    if run_limit is not None and final[2] and final[3] / final[2] > run_limit:
        failures.append(f"{final[3]} of {final[2]} packets flagged over the run, limit "
                        f"{100 * run_limit:.0f} %")

    # Symbols where the block departs from the model
    symbols = result["symbols"]
    first_symbol = int(symbols[0])
    rows = block_errors // info_bits - first_symbol
    rows = rows[(rows >= 0) & (rows < symbols.size)]
    block_count = np.bincount(rows, minlength=symbols.size)
    model_count = np.array([np.count_nonzero(wrong[s * info_bits:(s + 1) * info_bits]
                                             & known[s * info_bits:(s + 1) * info_bits])
                            for s in symbols])
    block_mer = block_symbol_mer(config, equalized, symbol_of)
    found = bursts(symbols, block_count, model_count)
    if len(found) > BURSTS_SHOWN:
        print(f"{name}: {len(found)} bursts, the {BURSTS_SHOWN} with most block errors shown")
        found = sorted(sorted(found, key=lambda burst: -burst[2])[:BURSTS_SHOWN])
    for first, last, block, model in found:
        rows = slice(first - first_symbol, last - first_symbol + 1)
        model_mer = np.nanmin(result["mer_symbol_db"][rows])
        seen = [block_mer[s] for s in range(first, last + 1) if s in block_mer]
        seen_text = f"{min(seen):.1f}" if seen else "none"
        print(f"METRIC {name} burst symbols {first} to {last} block_bit_errors {block} "
              f"model {model} worst_mer block {seen_text} model {model_mer:.1f} dB")

    # Equalized MER and estimate error of both in groups of symbols, where
    # both have a value
    model_mer = dict(zip(symbols.tolist(), result["mer_symbol_db"]))
    block_estimate = block_estimate_error(config, estimated, symbol_of)
    model_estimate = model_estimate_error(config, result)
    shared = [s for s in sorted(block_mer) if np.isfinite(model_mer.get(s, np.nan))]
    for group in range(0, len(shared), MER_GROUP):
        rows = shared[group:group + MER_GROUP]
        block = np.array([block_mer[s] for s in rows])
        model = np.array([model_mer[s] for s in rows])
        block_error = np.array([block_estimate.get(s, np.nan) for s in rows])
        model_error = np.array([model_estimate.get(s, np.nan) for s in rows])
        print(f"METRIC {name} symbols {rows[0]} to {rows[-1]} mer block mean {block.mean():.1f} "
              f"worst {block.min():.1f} model mean {model.mean():.1f} worst {model.min():.1f} dB, "
              f"estimate error block mean {np.nanmean(block_error):.1f} worst "
              f"{np.nanmax(block_error):.1f} model mean {np.nanmean(model_error):.1f} worst "
              f"{np.nanmax(model_error):.1f} dB")

    for text in failures:
        print(f"FAIL {name}: {text}")
    return 1 if failures else 0


def place_packets(packets):
    """(sequence number, flagged) of each model packet, a flagged one
    numbered from the correct packets around it."""
    numbers = [None if p["error"] else int.from_bytes(bytes(p["data"][1:5]), "big")
               for p in packets]
    known = [i for i, n in enumerate(numbers) if n is not None]
    placed = []
    for i, packet in enumerate(packets):
        if numbers[i] is not None:
            placed.append((numbers[i], False))
            continue
        before = [k for k in known if k < i]
        after = [k for k in known if k > i]
        if before:
            placed.append((numbers[before[-1]] + i - before[-1], True))
        elif after:
            placed.append((numbers[after[0]] - (after[0] - i), True))
        else:
            placed.append((i, True))
    return placed


def block_estimate_error(config, estimated, symbol_of):
    """Error of the block's estimate on the data cells against the channel
    that its own cells carry, y over the cell sent, in dB of that channel."""
    error = {}
    last = max(symbol_of.values(), default=0) + 1
    built = tx.build_cells(config, last)
    for window, y, h, valid in estimated:
        symbol = symbol_of.get(window)
        if symbol is None or symbol >= last or not valid:
            continue
        data = built["types"][symbol] == 0
        if len(y) != data.size:
            continue
        truth = np.array(y)[data] / built["cells"][symbol][data]
        difference = np.sum(np.abs(np.array(h)[data] - truth) ** 2)
        error[symbol] = 10 * np.log10(max(difference, 1e-30) / np.sum(np.abs(truth) ** 2))
    return error


def model_estimate_error(config, result):
    """The same figure for the model's estimate against its own cells."""
    error = {}
    symbols = result["symbols"]
    built = tx.build_cells(config, int(symbols[-1]) + 1)
    for row in np.flatnonzero(result["valid"]):
        symbol = symbols[row]
        data = built["types"][symbol] == 0
        truth = result["equalized"][row, data] * result["channel"][row, data] / \
            built["cells"][symbol][data]
        difference = np.sum(np.abs(result["channel"][row, data] - truth) ** 2)
        error[int(symbol)] = 10 * np.log10(max(difference, 1e-30) / np.sum(np.abs(truth) ** 2))
    return error


def block_symbol_mer(config, equalized, symbol_of):
    """CSI-weighted MER of each equalized symbol of the block, by symbol."""
    mer = {}
    if not equalized:
        return mer
    last = max(symbol_of.values(), default=0) + 1
    built = tx.build_cells(config, last)
    for window, z, csi in equalized:
        symbol = symbol_of.get(window)
        if symbol is None or symbol >= last:
            continue
        data = built["cells"][symbol][built["types"][symbol] == 0]
        if len(z) != data.size:
            continue
        weight = np.array(csi, dtype=np.float64) ** 2
        values = np.array(z) / CELL_UNIT
        error = np.sum(weight * np.abs(values - data) ** 2)
        mer[symbol] = 10 * np.log10(np.sum(weight * np.abs(data) ** 2) / max(error, 1e-30))
    return mer


def main(name, doppler_hz, reported=False, run_limit=None, paths=None):
    """Checks a Rayleigh test at doppler_hz, or with reported only prints
    its figures. Given the path delays, every window of a lock period must
    hold them all inside its guard span."""
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    try:
        return check(sys.argv[1], name, doppler_hz, reported, run_limit, paths)
    except Exception as error:  # a record that cannot be read or decoded fails
        print(f"FAIL {name}: {type(error).__name__}: {error}")
        return 1
