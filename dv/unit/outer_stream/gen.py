#!/usr/bin/env python3
# =============================================================================
# gen.py : decoded bit stream and expected packets for the outer decoder
# =============================================================================

import json
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import outer_ref as ref  # noqa: E402

SEED = 7001
STANDARD_SEED = 0x00A9  # 100101010000000 loaded into stages 1 to 15

# Stimulus flags, one hex digit per bit
FLAG_VALUE = 1
FLAG_RESTART = 2
FLAG_FLUSH = 4
FLAG_STALL = 8
FLAG_RESET = 16
FLAG_ERASE = 32

PHASE_ORDER = [3, 0, 5, 1, 6, 2, 7, 4]
CONFIRM_ORDER = [1, 3, 8]
PHASE_SEGMENT_PACKETS = 42
HUNT_PACKETS = 150
ERROR_PACKETS = 64
FLUSH_PACKETS = 54
NOISE_PACKETS = 10
HOLD_RESET = 0x80
OTHER_RESET = 3
# Bits of one symbol in 8K 64-QAM rate 7/8 and in 2K QPSK rate 1/2
SLIP_BITS = (31752, 1512)


def random_errors(rng, count):
    # Sync bytes are hit only by the directed cases
    positions = rng.choice(np.arange(1, ref.CODEWORD_BYTES), size=count, replace=False)
    return [(int(p), int(rng.integers(1, 256))) for p in positions]


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # -------------------------------------------------------------------------
    # Segment plan on one transmitted stream
    # -------------------------------------------------------------------------
    # Each phase segment starts just before a packet of the given group phase
    # and ends inside a packet, with sync_confirm cycling through 1, 3 and 8.
    # At sync_confirm 1 the segment starts a few bits before the sync byte,
    # because data bytes would lock first. The gap to the next segment is a
    # packet count that is not a multiple of 8, and once exactly 126 packets
    # with the sync bytes still 1632 bits apart.
    segments = []
    packet = 2
    plan = PHASE_ORDER[:4] + [None] + PHASE_ORDER[4:]
    for number, phase in enumerate(plan):
        confirm = CONFIRM_ORDER[number % len(CONFIRM_ORDER)]
        if phase is None:
            # The review case: 126 packets dropped, sync bytes still in step
            start = segments[-1]["end"] + 126 * ref.PACKET_BITS
            packet = -(-start // ref.PACKET_BITS)
        else:
            while packet % ref.GROUP != phase:
                packet += 1
            lead = int(rng.integers(8, 40)) if confirm == 1 else int(rng.integers(1, ref.PACKET_BITS))
            start = packet * ref.PACKET_BITS - lead
        end = (packet + PHASE_SEGMENT_PACKETS) * ref.PACKET_BITS + int(rng.integers(8, 1600))
        segments.append({"start": start, "end": end, "confirm": confirm,
                         "other": OTHER_RESET, "hold": HOLD_RESET, "seed": STANDARD_SEED,
                         "kind": "gap of 126" if phase is None else f"phase {phase}"})
        packet = end // ref.PACKET_BITS + int(rng.integers(3, 7))
        if (packet - end // ref.PACKET_BITS) % ref.GROUP == 0:
            packet += 1

    # sync_confirm 1 from a random bit, so that data bytes lock and lose sync
    # before the sync bytes are found
    start = packet * ref.PACKET_BITS + int(rng.integers(0, ref.PACKET_BITS))
    end = start + HUNT_PACKETS * ref.PACKET_BITS
    segments.append({"start": start, "end": end, "confirm": 1, "other": 1, "hold": 1,
                     "seed": STANDARD_SEED, "kind": "hunt through data"})
    packet = end // ref.PACKET_BITS + 3
    hunt_segments = len(plan) + 1

    # Held sync. Erased stretches replace the received bits with zeros, as the
    # Viterbi decoder gives for erased pairs, or with noise. 20 flagged
    # packets of zeros and 40 unflagged packets of noise keep sync, and the
    # codewords made wholly of zeros must leave flagged. The next segment
    # follows the noise burst without a gap, so only its restart mark can
    # lose sync. At a hold of 12 packets a burst of 20 loses sync, although
    # two of its kept-position bytes are the sync value not expected there.
    # A symbol is then removed from the stream with no restart mark, and then
    # three whole packets, which keeps the bit position and moves the group.
    # Zeros with no erasure mark while sync is held decode to all-zero
    # codewords that RS finds correct, and a slip of five whole packets
    # passes codewords of the new phase descrambled at the old group phase:
    # both must leave flagged (datasheet section 3.6).
    wrong_sync = (2, 8)
    for kind, spans, hold, removed, confirm, other in (
            ("erased sync bytes", [(20, 40, True, "zeros")], HOLD_RESET, 0, 3, OTHER_RESET),
            ("noise burst kept", [(20, 60, False, "noise")], HOLD_RESET, 0, 3, OTHER_RESET),
            ("restart in step", [], HOLD_RESET, 0, 3, OTHER_RESET),
            ("hold lost", [(30, 50, False, "noise")], 3, 0, 3, OTHER_RESET),
            ("slip 8K", [], HOLD_RESET, SLIP_BITS[0], 3, OTHER_RESET),
            ("slip 2K", [], HOLD_RESET, SLIP_BITS[1], 10, 5),
            ("slip of 3 packets", [], HOLD_RESET, 3 * ref.PACKET_BITS, 3, OTHER_RESET),
            ("zeros unmarked", [(20, 40, False, "zeros")], HOLD_RESET, 0, 3, OTHER_RESET),
            ("slip of 5 packets", [], HOLD_RESET, 5 * ref.PACKET_BITS, 3, OTHER_RESET)):
        if kind == "restart in step":
            start = segments[-1]["end"]
            packet = -(-start // ref.PACKET_BITS)
        else:
            start = packet * ref.PACKET_BITS - int(rng.integers(1, ref.PACKET_BITS))
        offset = packet * ref.PACKET_BITS - start
        length = 110 if kind != "restart in step" else 60
        end = (packet + length) * ref.PACKET_BITS + int(rng.integers(8, 1600)) + removed
        segment = {"start": start, "end": end, "confirm": confirm, "other": other,
                   "hold": hold, "seed": STANDARD_SEED, "kind": kind,
                   "spans": [(offset + first * ref.PACKET_BITS - 100,
                              offset + last * ref.PACKET_BITS + 100, flagged, fill)
                             for first, last, flagged, fill in spans]}
        if kind == "hold lost":
            segment["wrong_sync"] = [offset + (30 + k) * ref.PACKET_BITS for k in wrong_sync]
        if removed:
            cut = offset + 40 * ref.PACKET_BITS + int(rng.integers(0, ref.PACKET_BITS))
            segment["removed"] = (cut, removed)
        segments.append(segment)
        packet = end // ref.PACKET_BITS + 5

    # One phase segment ends in a reset instead of a restart alone
    segments[6]["reset"] = True

    # Error scenarios with another seed, a confirmation count above 8 and a
    # flush while a packet is on the bus
    error_seed = 0x5A3C
    while packet % ref.GROUP != 2:
        packet += 1
    error_first = packet
    error_start = packet * ref.PACKET_BITS - 40
    error_end = (packet + ERROR_PACKETS) * ref.PACKET_BITS + 800
    segments.append({"start": error_start, "end": error_end, "confirm": 10,
                     "other": OTHER_RESET, "hold": HOLD_RESET, "seed": error_seed,
                     "kind": "errors", "flushed": True})

    # After the flush the stream continues without a gap, then turns to noise
    # that loses sync at a hold of 4 packets
    flush_start = error_end
    flush_end = (error_end // ref.PACKET_BITS + FLUSH_PACKETS) * ref.PACKET_BITS
    segments.append({"start": flush_start, "end": flush_end, "confirm": 3,
                     "other": OTHER_RESET, "hold": 1, "seed": STANDARD_SEED,
                     "kind": "after flush", "noise": True})

    total_packets = flush_end // ref.PACKET_BITS + 2

    # -------------------------------------------------------------------------
    # Codeword errors
    # -------------------------------------------------------------------------
    errors = {}
    for segment in segments[:hunt_segments]:
        first = -(-segment["start"] // ref.PACKET_BITS)
        last = segment["end"] // ref.PACKET_BITS
        for index in range(first, last):
            if rng.random() < 0.3:
                errors[index] = random_errors(rng, int(rng.integers(1, 9)))
        bad = int(rng.integers(first + 30, last - 11))
        errors[bad] = random_errors(rng, int(rng.integers(9, 20)))

    # A 0x47 turned into 0xB8 after the first 0xB8, before it is confirmed
    phase_zero = next(s for s in segments if s["kind"] == "phase 0")
    false_b8 = -(-phase_zero["start"] // ref.PACKET_BITS) + 3
    errors[false_b8] = [(0, ref.SYNC ^ ref.SYNC_INVERTED)]

    # Inverted sync byte before lock, at group phase 5
    errors[error_first + 3] = [(0, ref.SYNC ^ ref.SYNC_INVERTED)]
    # Group start lost to an uncorrectable codeword covering its 0xB8
    group_hit = error_first + 30
    assert group_hit % ref.GROUP == 0
    errors[group_hit] = [(0, 0x5A)] + [(p, int(rng.integers(1, 256)))
                                       for p in rng.choice(np.arange(1, 204), 11, replace=False)]
    # 0x47 turned into 0xB8 after lock
    errors[group_hit + 10] = [(0, ref.SYNC ^ ref.SYNC_INVERTED)]
    # Two missed sync bytes in a row, held
    errors[group_hit + 12] = [(0, 0x01), (40, 0x11)]
    errors[group_hit + 13] = [(0, 0x10)]
    # Correctable and uncorrectable codewords around them
    for index in range(group_hit + 14, group_hit + 24):
        errors[index] = random_errors(rng, int(rng.integers(1, 9)))
    errors[group_hit + 17] = random_errors(rng, 12)
    for index in range(flush_start // ref.PACKET_BITS + 20, flush_start // ref.PACKET_BITS + 40, 3):
        errors[index] = random_errors(rng, int(rng.integers(1, 9)))

    def seed_of_packet(index):
        for segment in segments:
            if segment["start"] <= index * ref.PACKET_BITS < segment["end"]:
                return segment["seed"]
        return STANDARD_SEED

    transport, codewords, stream = ref.transmit(rng, total_packets, seed_of_packet, errors)
    tx_bits = ref.to_bits(stream)

    # -------------------------------------------------------------------------
    # Received bits and expected packets
    # -------------------------------------------------------------------------
    flags = []
    config = []
    expected = []
    for number, segment in enumerate(segments):
        bits = tx_bits[segment["start"]:segment["end"]].copy()
        removed = segment.get("removed")
        if removed:
            cut, count = removed
            bits = np.concatenate([bits[:cut], bits[cut + count:]])
        if segment.get("noise"):
            bits = np.concatenate([bits, rng.integers(0, 2, NOISE_PACKETS * ref.PACKET_BITS)])
        near = np.zeros(len(bits), dtype=bool)
        for first, last, flagged, fill in segment.get("spans", []):
            bits[first:last] = rng.integers(0, 2, last - first) if fill == "noise" else 0
            near[first:last] = flagged
        for offset in segment.get("wrong_sync", []):
            # The sync value the kept counter does not expect at this packet
            group_start = (segment["start"] + offset) // ref.PACKET_BITS % ref.GROUP == 0
            value = ref.SYNC if group_start else ref.SYNC_INVERTED
            bits[offset:offset + 8] = np.unpackbits(np.array([value], dtype=np.uint8))
        emitted, status, lock = ref.segment_output(bits, segment["start"], segment["confirm"],
                                                   segment["other"], segment["hold"],
                                                   segment["seed"], near, removed)
        segment_flags = [int(b) * FLAG_VALUE + int(e) * FLAG_ERASE for b, e in zip(bits, near)]
        segment_flags[0] |= FLAG_RESTART
        config.append(f"{len(flags):x} {segment['confirm']:x} {segment['other']:x} "
                      f"{segment['hold']:x} {segment['seed']:x}\n")
        if segment.get("flushed") or segment.get("reset"):
            # Stall the sink three packets before the end, flush at the end
            segment_flags[-3 * ref.PACKET_BITS] |= FLAG_STALL
        if number > 0 and segments[number - 1].get("flushed"):
            segment_flags[0] |= FLAG_FLUSH
        if number > 0 and segments[number - 1].get("reset"):
            segment_flags[0] |= FLAG_RESET
        flags.extend(segment_flags)

        for index, fail, data in emitted:
            if not fail:
                assert data == transport[index], f"model lost packet {index}"
        episodes = ref.find_locks(bits, segment["confirm"], segment["other"], segment["hold"])
        entry = {
            "kind": segment["kind"],
            "episodes": len(episodes),
            "lost": [episode[2] for episode in episodes],
            "moves": [episode[3] for episode in episodes],
            "lock": lock,
            "flushed": bool(segment.get("flushed")),
            "reset": bool(segment.get("reset")),
            "status": status,
            "packets": [{"index": i, "fail": f, "data": d.hex()} for i, f, d in emitted],
        }
        if removed:
            # Packet 0 of the new phase is the first whose sync byte follows
            # the slip whole, and the bound is that of the outer decoder
            # datasheet, section 3.4, on the first packet passed on
            cut, count = removed
            packet_zero = -(-(segment["start"] + cut + count) // ref.PACKET_BITS)
            confirm_limit = max(segment["confirm"], 1)
            other_limit = max(segment["other"], 1)
            # Sync moves at confirmation O of the new phase, and the codeword
            # of that sync byte is the first whose bytes all follow the move.
            # The packet cut at the move may be lost beside those the slip
            # carried.
            first_bound = max(15, confirm_limit - 1) + other_limit - 1
            missing_bound = -(-count // ref.PACKET_BITS) + 1
            entry["slip"] = {"packet_zero": packet_zero, "first_bound": first_bound,
                             "missing_bound": missing_bound}
        expected.append(entry)
        print(f"segment {number} ({segment['kind']}): lock at packet {lock}, "
              f"{len(emitted)} packets, {status['uncorrectable']} uncorrectable, "
              f"lost {entry['lost']}, moves {entry['moves']}")

    assert all(len(e["packets"]) >= ref.GROUP for e in expected)
    phases = {-(-s["start"] // ref.PACKET_BITS) % ref.GROUP for s in segments[:len(plan)]}
    assert phases == set(range(ref.GROUP)), phases
    assert {s["confirm"] for s in segments} >= set(CONFIRM_ORDER)
    hunt = expected[len(plan)]
    assert hunt["lock"] == -1 and hunt["packets"], "the hunt segment never locked on data"

    by_kind = {e["kind"]: e for e in expected}
    assert by_kind["erased sync bytes"]["lost"] == [False], "erased sync bytes lost sync"
    assert by_kind["noise burst kept"]["lost"] == [False], "the noise burst lost sync"
    burst = by_kind["noise burst kept"]["packets"]
    assert [p["index"] for p in burst] == list(range(burst[0]["index"], burst[-1]["index"] + 1))
    assert any(p["fail"] for p in burst), "the noise burst flagged no packet"
    assert by_kind["hold lost"]["lost"][0], "the hold did not lose sync"
    assert by_kind["zeros unmarked"]["lost"] == [False], "unmarked zeros lost sync"
    for kind in ("slip 8K", "slip 2K", "slip of 3 packets", "slip of 5 packets"):
        assert by_kind[kind]["lost"] == [False], f"{kind}: {by_kind[kind]['lost']}"
        assert by_kind[kind]["moves"] == [1], f"{kind}: {by_kind[kind]['moves']} moves"

    (outdir / "stim.hex").write_text("".join(f"{f:02x}\n" for f in flags))
    (outdir / "stim_count.txt").write_text(f"{len(flags)} {len(config)}\n")
    (outdir / "config.txt").write_text("".join(config))
    (outdir / "expected.json").write_text(json.dumps(expected))
    transmitted = {i: p.hex() for i, p in enumerate(transport)}
    (outdir / "transmitted.json").write_text(json.dumps(transmitted))
    print(f"bits {len(flags)}, packets expected {sum(len(e['packets']) for e in expected)}")


if __name__ == "__main__":
    main()
