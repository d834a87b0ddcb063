#!/usr/bin/env python3
# =============================================================================
# check.py : anchor on the true first path once the readings have gathered
# =============================================================================
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "trk_profile"))
from profile_model import NU  # noqa: E402

TOLERANCE = 9       # thirds, edge against the path
SETTLED = 8         # last profiles of a case checked


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "expect.txt")) as handle:
        cases = [line.split() for line in handle if line.strip()]
    with open(os.path.join(outdir, "result.txt")) as handle:
        rows = [[int(v) for v in line.split()] for line in handle if line.strip()]
    errors = []
    index = 0
    for name, mode, count, first, span, moves in cases:
        nu = NU[int(mode)]
        count = int(count)
        first, span, moves = float(first), float(span), int(moves)
        block = rows[index:index + count]
        index += count
        if len(block) != count:
            errors.append(f"{name}: {len(block)} profiles recorded for {count}")
            continue
        seen_moves = block[-1][5]
        # the first extent after each reading move is flagged, and no other
        flagged = 0
        previous = 0
        for number, (_, _, usable, _, _, moves_now, reread) in enumerate(block):
            if not usable:
                continue
            if reread != int(moves_now != previous):
                errors.append(f"{name}: profile {number} reread {reread} with moves "
                              f"{previous} then {moves_now}")
            flagged += reread
            previous = moves_now
        for number, (_, start, usable, edge_first, edge_last, _, _) in \
                enumerate(block[-SETTLED:], count - SETTLED):
            offset = (edge_first - first + nu / 2) % nu - nu / 2
            if not usable:
                errors.append(f"{name}: profile {number} not usable")
            elif abs(offset) > TOLERANCE:
                errors.append(f"{name}: profile {number} first edge {edge_first}, "
                              f"true first path at {first:.1f} modulo {nu}")
            elif abs(edge_first - first) > TOLERANCE:
                # Right reading placed a whole profile period away, which moves
                # the extent centre and the window by P
                errors.append(f"{name}: profile {number} first edge {edge_first}, "
                              f"true first path at {first:.1f}, {round((edge_first - first) / nu)} "
                              f"periods away")
            elif abs(edge_last - edge_first - span) > TOLERANCE:
                errors.append(f"{name}: profile {number} span {edge_last - edge_first}, "
                              f"channel {span:.1f}")
        if moves and seen_moves == 0:
            errors.append(f"{name}: the reading check never moved the anchor")
        if not moves and seen_moves != 0:
            errors.append(f"{name}: {seen_moves} reading moves on a right anchor")
        print(f"METRIC trk_reading {name} moves {seen_moves} reread_extents {flagged}")
    if index != len(rows):
        errors.append(f"{len(rows)} profiles recorded for {index}")
    for line in errors:
        print(line)
    print("check: " + ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
