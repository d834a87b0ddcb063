#!/usr/bin/env python3
# =============================================================================
# check.py : TPS frames, frame sync and frame reference against the model
# =============================================================================

import json
import pathlib
import sys

SYMBOLS_PER_FRAME = 68
TPS_BITS = 67
SYNC_BITS = 16
TIMING_SLACK = 2 * SYMBOLS_PER_FRAME


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def model_segment(segment):
    # Frame sync by the rules of the datasheet on the transmitted bits.
    # Returns per fed symbol the frame sync after it and the latched frames.
    frames = segment["frames"]
    word = segment["word"]
    confirm = max(segment["confirm"], 1)
    miss = max(segment["miss"], 1)
    history = []
    run = 0
    state, count = "hunt", 0
    previous = None
    sync_after = []
    latched = []
    for symbol in segment["symbols"]:
        frame, index = symbol["frame"], symbol["index"]
        if not symbol["closes"]:
            sync_after.append(state == "held")
            continue
        decided = (previous is not None and symbol["whole"] and previous["whole"]
                   and not symbol["seq_break"]
                   and symbol["seq"] == (previous["seq"] + 1) % 256)
        if index > 0:
            value = int(frames[frame]["bits"][index - 1])
        else:
            value = sum(int(b) for b in frames[frame - 1]["bits"]) % 2 if frame > 0 else 0
        history = (history + [value if decided else 0])[-TPS_BITS:]
        run = min(run + 1, TPS_BITS) if decided else 0
        sync = 0
        for bit in history[-SYNC_BITS:]:
            sync = (sync << 1) | bit
        seen = run >= SYNC_BITS and sync in (word, word ^ 0xFFFF)
        slot = index == SYNC_BITS and run >= SYNC_BITS
        if state == "hunt":
            if seen:
                state, count = ("held", 0) if confirm == 1 else ("check", 1)
        elif state == "check":
            if slot:
                if not seen:
                    state = "hunt"
                elif count + 1 >= confirm:
                    state, count = "held", 0
                else:
                    count += 1
        elif slot:
            if seen:
                count = 0
            elif count + 1 >= miss:
                state, count = "hunt", 0
            else:
                count += 1
        sync_after.append(state == "held")
        if state == "held" and index == SYMBOLS_PER_FRAME - 1 and run == TPS_BITS:
            latched.append(frame)
        previous = symbol
    return sync_after, latched


def edges(values):
    return [i for i in range(1, len(values)) if values[i] != values[i - 1]] + (
        [0] if values and values[0] else [])


def main():
    outdir = pathlib.Path(sys.argv[1])
    try:
        expected = json.loads((outdir / "expected.json").read_text())
        status_lines = [l.split() for l in (outdir / "status.txt").read_text().splitlines() if l]
        frame_lines = [l.split() for l in (outdir / "frames.txt").read_text().splitlines() if l]
        status = [list(map(int, l)) for l in status_lines]
        frames_out = [list(map(int, l[:7])) + [int(l[7], 16)] for l in frame_lines]
    except (OSError, ValueError, IndexError) as error:
        fail(f"missing or unreadable output: {error}")
    symbols = [s for segment in expected for s in segment["symbols"]]
    if len(status) != len(symbols) or any(len(l) != 8 for l in status):
        fail(f"status.txt has {len(status)} lines for {len(symbols)} symbols")

    errors = 0
    base = 0
    pulses = iter(frames_out)
    frames_seen = 0
    mismatch_checked = 0
    held_off = 0
    for number, segment in enumerate(expected):
        count = len(segment["symbols"])
        rows = status[base:base + count]
        sync_rtl = [bool(r[1]) for r in rows]
        sync_model, latched_model = model_segment(segment)

        # Rise and fall within two frames of the model's
        rtl_edges, model_edges = edges(sync_rtl), edges(sync_model)
        print(f"segment {number}: frame sync edges at {rtl_edges}, model {model_edges}")
        if len(rtl_edges) != len(model_edges) or any(
                abs(a - b) > TIMING_SLACK for a, b in zip(rtl_edges, model_edges)):
            print(f"segment {number}: frame sync timing differs from the model by over two frames")
            errors += 1
        exact = int(sync_rtl == sync_model)
        print(f"METRIC segment{number}_sync_timing_exact {exact}")

        # Frame reference and pilot-phase comparison on every symbol in sync.
        # A symbol in sync whose pilot phase is known and differs from the
        # frame index disagrees, and phase_mismatch needs a run of phase_run.
        limit = max(segment["phase_run"], 1)
        run = 0
        for row, symbol in zip(rows, segment["symbols"]):
            if not symbol["closes"]:
                continue
            disagree = bool(row[1] and symbol["pilot_ok"]
                            and symbol["pilot_phase"] != symbol["index"] % 4)
            run = run + 1 if disagree else 0
            if not row[1]:
                if row[4]:
                    print(f"symbol {row[0]}: phase_mismatch without frame sync")
                    errors += 1
                continue
            if row[2] != symbol["seq"] or row[3] != symbol["index"]:
                print(f"symbol {row[0]}: frame reference seq {row[2]} idx {row[3]}, "
                      f"expected seq {symbol['seq']} idx {symbol['index']}")
                errors += 1
            want = int(run >= limit)
            if row[4] != want:
                print(f"symbol {row[0]}: phase_mismatch {row[4]}, expected {want} "
                      f"(run {run} of {limit})")
                errors += 1
            mismatch_checked += want
            held_off += int(disagree and not want)

        # Latched frames: every whole frame whose last symbol the unit saw in
        # sync, with its bits and number
        complete = set(latched_model)
        in_sync_ends = set()
        for position, symbol in enumerate(segment["symbols"]):
            if symbol["index"] == SYMBOLS_PER_FRAME - 1 and sync_rtl[position]:
                in_sync_ends.add(symbol["frame"])
        whole_frames = set()
        for frame in range(len(segment["frames"])):
            members = [s for s in segment["symbols"] if s["frame"] == frame]
            if (len(members) == SYMBOLS_PER_FRAME
                    and all(s["whole"] and s["closes"] for s in members)
                    and not any(s["seq_break"] for s in members)):
                whole_frames.add(frame)
        want_latched = sorted(whole_frames & in_sync_ends)
        got_latched = []
        previous_latched = None
        for _ in range(len(want_latched) + 8):
            line = next(pulses, None)
            if line is None or line[0] >= base + count:
                if line is not None:
                    pulses = iter([line] + list(pulses))
                break
            done, valid, idx, frame_number, superframe, frame_count, _, bits = line
            # The pulse comes while the feeder waits after the symbol's last cell
            symbol = symbols[done]
            frame = symbol["frame"]
            frames_seen += 1
            got_latched.append(frame)
            truth = segment["frames"][frame]
            value = sum(int(b) << i for i, b in enumerate(truth["bits"]))
            if not valid or idx != SYMBOLS_PER_FRAME - 1 or symbol["index"] != idx:
                print(f"frame {frame}: latched at index {idx} of symbol {symbol['index']}")
                errors += 1
            if bits != value:
                print(f"frame {frame}: bits {bits:017x}, transmitted {value:017x}")
                errors += 1
            if frame_number != truth["number"]:
                print(f"frame {frame}: number {frame_number}, transmitted {truth['number']}")
                errors += 1
            want_super = int(previous_latched == frame - 1)
            if superframe != want_super:
                print(f"frame {frame}: superframe_sync {superframe}, expected {want_super}")
                errors += 1
            if frame_count != len(got_latched):
                print(f"frame {frame}: frame_count {frame_count}")
                errors += 1
            previous_latched = frame
        if got_latched != want_latched:
            print(f"segment {number}: latched frames {got_latched}, expected {want_latched}, "
                  f"model {sorted(complete)}")
            errors += 1
        print(f"METRIC segment{number}_frames_latched {len(got_latched)}")
        base += count

    if next(pulses, None) is not None:
        print("frame pulses beyond the last segment")
        errors += 1
    if mismatch_checked == 0:
        print("no symbol with a wrong pilot phase was checked in sync")
        errors += 1
    if held_off == 0:
        print("no disagreeing symbol was checked inside a run shorter than phase_run")
        errors += 1
    print(f"METRIC frames_latched {frames_seen}")
    print(f"METRIC phase_mismatch_symbols {mismatch_checked}")
    print(f"METRIC phase_disagree_held_symbols {held_off}")
    if errors:
        fail(f"{errors} errors")
    print("PASS")


if __name__ == "__main__":
    main()
