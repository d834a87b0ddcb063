#!/usr/bin/env python3
# =============================================================================
# check.py : outer decoder packets against the transmitter-side model
# =============================================================================

import json
import pathlib
import sys


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def main():
    outdir = pathlib.Path(sys.argv[1])
    try:
        expected = json.loads((outdir / "expected.json").read_text())
        transmitted = json.loads((outdir / "transmitted.json").read_text())
        lines = (outdir / "packets.txt").read_text().split("\n")
        flush_packets, flush_bytes = map(int, (outdir / "flush.txt").read_text().split())
        reset_packets = int((outdir / "reset.txt").read_text().split()[0])
        status = list(map(int, (outdir / "status.txt").read_text().split()))
    except (OSError, ValueError) as error:
        fail(f"missing or unreadable output: {error}")
    if len(status) != 5:
        fail("status.txt needs five counters")

    received = []
    for number, line in enumerate(lines):
        if not line.strip():
            continue
        parts = line.split()
        if len(parts) != 2 or parts[0] not in ("0", "1") or len(parts[1]) != 376:
            fail(f"packets.txt line {number + 1} unparsed")
        received.append((parts[0] == "1", parts[1]))

    # Scoreboard: every unflagged packet carries a transmitted sequence number
    # in bytes 1 to 4, has that packet's content and arrives in order
    wrong = 0
    last_index = -1
    seen = set()
    for number, (flagged, data) in enumerate(received):
        if flagged:
            continue
        index = int(data[2:10], 16)
        if transmitted.get(str(index)) != data:
            print(f"unflagged packet {number} matches no transmitted packet")
            wrong += 1
        elif index <= last_index:
            print(f"packet {number} (transmitted {index}) out of order")
            wrong += 1
        else:
            last_index = index
            seen.add(index)
    print(f"METRIC unflagged_wrong {wrong}")

    # Exact sequence per segment. The flush comes 800 bits after the last
    # codeword of its segment completes, far beyond the decoder latency, so
    # the FIFO holds the rest of the segment and all of it must arrive.
    position = 0
    mismatches = 0
    flushed_seen = False
    reset_seen = False
    for number, segment in enumerate(expected):
        packets = segment["packets"]
        if segment["flushed"]:
            bus = flush_packets + 1 - position
            if bus < 1 or bus > len(packets):
                fail(f"segment {number}: bus packet {bus} at the flush, model has {len(packets)}")
            stored = len(packets) - bus
            print(f"METRIC flush_stored {stored}")
            if stored < 1:
                fail(f"segment {number}: no whole packet stored behind the bus packet at the flush")
            unseen = [p["index"] for p in packets[bus:] if not p["fail"] and p["index"] not in seen]
            if unseen:
                print(f"packets stored at the flush missing from the scoreboard: {unseen}")
                mismatches += len(unseen)
            flushed_seen = True
        if segment["reset"]:
            # Packets not wholly taken before the reset are lost
            count = reset_packets - position
            if count < 0 or count > len(packets):
                fail(f"segment {number}: {count} packets before the reset, model has {len(packets)}")
            print(f"METRIC reset_lost {len(packets) - count}")
            packets = packets[:count]
            reset_seen = True
        if "slip" in segment:
            # The new phase against the bound, on the received packets
            slip = segment["slip"]
            own = received[position:position + len(packets)]
            indices = [int(d[2:10], 16) if not f else None for f, d in own]
            after = [i for i in indices if i is not None and i >= slip["packet_zero"]]
            before = [i for i in indices if i is not None and i < slip["packet_zero"]]
            if not after or not before:
                print(f"segment {number} ({segment['kind']}): no packet before or after the slip")
                mismatches += 1
            else:
                # Packets that never left: the span between the last correct
                # packet before the slip and the first after it, less the
                # flagged packets delivered in between
                kind = segment["kind"].replace(" ", "_")
                first = after[0] - slip["packet_zero"]
                between = indices[indices.index(before[-1]) + 1:indices.index(after[0])]
                missing = after[0] - before[-1] - 1 - len(between)
                print(f"METRIC {kind}_first_packet {first}")
                print(f"METRIC {kind}_flagged_between {len(between)}")
                print(f"METRIC {kind}_missing {missing}")
                if first > slip["first_bound"]:
                    print(f"segment {number}: first packet of the new phase is packet {first}, "
                          f"bound {slip['first_bound']}")
                    mismatches += 1
                if missing > slip["missing_bound"]:
                    print(f"segment {number}: {missing} packets never left, "
                          f"bound {slip['missing_bound']}")
                    mismatches += 1
        for offset, packet in enumerate(packets):
            if position >= len(received):
                print(f"segment {number}: packet {packet['index']} missing")
                mismatches += 1
                continue
            flagged, data = received[position]
            if flagged != packet["fail"] or data != packet["data"]:
                print(f"segment {number} ({segment['kind']}) packet {packet['index']}: "
                      f"flag {int(flagged)} expected {int(packet['fail'])}, "
                      f"bytes {'equal' if data == packet['data'] else 'differ'}")
                mismatches += 1
            position += 1
    if position != len(received):
        print(f"{len(received) - position} packets beyond the model's")
        mismatches += 1
    if not flushed_seen or not reset_seen:
        fail("no flushed or no reset segment in the expected list")
    print(f"METRIC packets_received {len(received)}")
    print(f"METRIC packets_flagged {sum(1 for f, _ in received if f)}")
    print(f"METRIC sequence_mismatches {mismatches}")
    print(f"METRIC flush_bytes_before {flush_bytes}")

    # Counters restart at the flush, so only the last segment counts
    model = expected[-1]["status"]
    want = [model["packets"], model["bytes"], model["bits"], model["uncorrectable"], 0]
    names = ["packet_count", "corrected_bytes", "corrected_bits", "uncorrectable", "drop_count"]
    counter_errors = 0
    for name, got, value in zip(names, status, want):
        print(f"METRIC {name} {got}")
        if got != value:
            print(f"{name} {got}, model {value}")
            counter_errors += 1

    if wrong or mismatches or counter_errors:
        fail(f"{wrong} wrong unflagged, {mismatches} sequence mismatches, "
             f"{counter_errors} counter errors")
    print("PASS")


if __name__ == "__main__":
    main()
