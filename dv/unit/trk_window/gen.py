#!/usr/bin/env python3
# =============================================================================
# gen.py : window generator scenario and expected windows
# =============================================================================
import os
import sys

NU = {0: 2048, 1: 8192}
GUARD_DIV = {0: 32, 1: 16, 2: 8, 3: 4}
SAMPLES = 60000

# Events before global sample g: timing (count, mode, guard, frac), integer
# word, flush
EVENTS = {
    5000: ("timing", 700, 0, 2, 1234),
    12000: ("int", -3 << 16),
    12500: ("timing", 14000, 0, 3, -2222),
    30000: ("flush",),
    30100: ("timing", 9000, 1, 0, 777),
}


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    beats = []
    updates = []
    count = 0
    seq = 0
    pending_break = True
    timing = None
    next_start = None
    position = None
    mode = guard = 0
    frac = integer = word = 0
    window_index = -1
    for sample in range(SAMPLES):
        event = EVENTS.get(sample)
        if event is not None:
            if event[0] == "flush":
                count, seq, pending_break, timing, position = 0, 0, True, None, None
                frac = integer = word = 0
            elif event[0] == "int":
                integer = event[1]
            else:
                _, start, mode, guard, frac = event
                timing = start
                period = NU[mode] + NU[mode] // GUARD_DIV[guard]
                while timing < count:
                    timing += period
                next_start = timing
                position = None
                pending_break = True
        if timing is not None and count == next_start:
            period = NU[mode] + NU[mode] // GUARD_DIV[guard]
            next_start += period
            position = 0
            window_index += 1
            beats.append((count, 1, mode, guard, seq, int(pending_break)))
            seq = (seq + 1) % 256
            pending_break = False
        elif position is not None and 0 < position + 1 < NU[mode]:
            position += 1
            beats.append((count, 0, mode, guard, (seq - 1) % 256, 0))
        else:
            # The first sample after a whole window is its end, where the
            # NCO word goes out if it has changed
            if position is not None and position + 1 == NU[mode]:
                target = frac + integer
                if target != word:
                    word = target
                    updates.append((window_index, word))
            position = None
        count += 1
    with open(os.path.join(outdir, "events.txt"), "w") as handle:
        handle.write(f"{SAMPLES} {len(EVENTS)}\n")
        for sample, event in sorted(EVENTS.items()):
            kind = {"timing": 0, "int": 1, "flush": 2}[event[0]]
            fields = list(event[1:]) + [0] * (4 - len(event[1:]))
            handle.write(f"{sample} {kind} " + " ".join(str(v) for v in fields) + "\n")
    with open(os.path.join(outdir, "beats.txt"), "w") as handle:
        handle.write(f"{len(beats)}\n")
        for row in beats:
            handle.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(outdir, "updates.txt"), "w") as handle:
        handle.write(f"{len(updates)}\n")
        for row in updates:
            handle.write(" ".join(str(v) for v in row) + "\n")


if __name__ == "__main__":
    main()
