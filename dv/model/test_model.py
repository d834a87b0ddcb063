#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-checks of the reference model and table sets
# =============================================================================

import os
import shutil
import sys
import tempfile
import time
import traceback

sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import numpy as np  # noqa: E402

from model import common, doppler_readout, outer, rx, tables, tx, viterbi  # noqa: E402

CASES = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))
RESULTS = []


def check(condition, message):
    if not condition:
        raise AssertionError(message)


def case(function):
    def run():
        started = time.time()
        try:
            function()
            RESULTS.append((function.__name__, True, ""))
            status = "PASS"
        except Exception as error:  # every failure is reported, never skipped
            RESULTS.append((function.__name__, False, str(error)))
            status = "FAIL"
            traceback.print_exc()
        print(f"{status} {function.__name__} ({time.time() - started:.1f} s)", flush=True)
    run.__name__ = function.__name__
    return run


# -----------------------------------------------------------------------------
# Table sets
# -----------------------------------------------------------------------------
@case
def test_tables_pass_checker():
    violations = tables.check_tables(CASES)
    check(violations == [], f"committed tables violate rules: {violations}")


@case
def test_tables_regenerate_identically():
    sys.path.insert(0, CASES)
    import gen_tables
    with tempfile.TemporaryDirectory() as directory:
        check(gen_tables.main(directory) == 0, "generator reported violations")
        names = sorted(n for n in os.listdir(directory) if n.endswith(".hex"))
        check(len(names) == 11, f"generator wrote {len(names)} files")
        for name in names:
            with open(os.path.join(directory, name)) as fresh, \
                    open(os.path.join(CASES, name)) as committed:
                check(fresh.read() == committed.read(), f"{name} differs from the committed file")


def _checker_with(replacements):
    with tempfile.TemporaryDirectory() as directory:
        for name in os.listdir(CASES):
            if name.endswith(".hex") and not name.startswith("bad_"):
                shutil.copy(os.path.join(CASES, name), directory)
        for name, values in replacements.items():
            tables.write_hex(os.path.join(directory, f"{name}.hex"), values, 4)
        return tables.check_tables(directory)


@case
def test_bad_continual_pilots_rejected():
    bad = tables.read_hex(os.path.join(CASES, "bad_cp_2k.hex"))
    check(bad.size == 45 and np.all(bad % 12 == 0), "bad set is not 45 pilots on k = 0 mod 12")
    violations = _checker_with({"cp_2k": bad})
    check(any("counts on k mod 12" in v for v in violations),
          f"class counts not reported: {violations}")

    # Without the class rule the set would give the wrong data-cell count
    tps = tables.read_hex(os.path.join(CASES, "tps_2k.hex"))
    counts = [int(np.sum(tables.cell_types("2k", s, bad, tps) == 0)) for s in range(4)]
    check(counts != [1512] * 4, f"bad set gives {counts} data cells")


@case
def test_checker_rejects_each_rule():
    good = tables.load_tables(CASES)
    tps_on_pilot_grid = good.tps["2k"].copy()
    tps_on_pilot_grid[3] = 3 * (tps_on_pilot_grid[3] // 3)
    hq_repeat = good.hq["8k"].copy()
    hq_repeat[10] = hq_repeat[11]
    perm_short = good.perm["16qam"][:-1]
    cp_unsorted = good.cp["8k"].copy()
    cp_unsorted[[5, 6]] = cp_unsorted[[6, 5]]
    cp_without_edge = good.cp["2k"].copy()
    cp_without_edge[-1] = cp_without_edge[-1] - 12
    cases = {
        "tps_2k": ({"tps_2k": np.sort(tps_on_pilot_grid)}, "multiple of 3"),
        "hq_8k": ({"hq_8k": hq_repeat}, "not a permutation"),
        "perm_16qam": ({"perm_16qam": perm_short}, "entries, expected 504"),
        "cp_8k": ({"cp_8k": cp_unsorted}, "not strictly ascending"),
        "cp_2k": ({"cp_2k": cp_without_edge}, "must both be present"),
        "seeds": ({"seeds": [0x7FF, good.dispersal_seed, good.tps_sync]}, "all ones"),
    }
    for label, (replacement, text) in cases.items():
        violations = _checker_with(replacement)
        check(any(text in v for v in violations), f"{label}: expected '{text}' in {violations}")


# -----------------------------------------------------------------------------
# Sequences and mapping
# -----------------------------------------------------------------------------
@case
def test_pilot_prbs():
    start = common.pilot_prbs(0x7FF, 16)
    check(list(start) == [1] * 11 + [0] * 5, f"all-ones seed gives {start}")
    bits = common.pilot_prbs(tables.load_tables(CASES).pilot_seed, 3000).astype(int)
    check(np.all(bits[11:] == bits[:-11] ^ bits[2:-9]), "sequence breaks o[n] = o[n-11] ^ o[n-9]")


@case
def test_dispersal_prbs():
    prbs = common.DispersalPrbs(0x4C1B)
    bits = np.array([prbs.step() for _ in range(32767 + 40)])
    check(np.all(bits[15:] == bits[1:-14] ^ bits[:-15]), "sequence breaks o[n] = o[n-14] ^ o[n-15]")
    check(np.array_equal(bits[:40], bits[32767:32767 + 40]), "period is not 32767")
    check(not np.array_equal(bits[:40], bits[1000:1040]), "sequence is constant")

    # Group of 8 packets, sync bytes untouched, PRBS idle only in the first sync byte
    packets = tx.make_packets(8, 5)
    scrambled = tx.energy_dispersal(packets, 0x4C1B)
    check(scrambled[0, 0] == 0xB8 and np.all(scrambled[1:, 0] == 0x47), "sync bytes wrong")
    reference = common.DispersalPrbs(0x4C1B)
    expected = []
    for packet in range(8):
        for index in range(188):
            value = reference.byte() if (packet > 0 or index > 0) else None
            expected.append(0 if index == 0 else value)
    mask = np.array(expected, dtype=np.uint8).reshape(8, 188)
    check(np.array_equal((scrambled ^ packets)[:, 1:], mask[:, 1:]), "payload not XORed with the PRBS")


@case
def test_gray_mapping():
    table = {0b000: -7, 0b001: -5, 0b011: -3, 0b010: -1, 0b110: 1, 0b111: 3, 0b101: 5, 0b100: 7}
    for code, level in table.items():
        bits = np.array([[(code >> 2) & 1, (code >> 1) & 1, code & 1]])
        check(tx.gray_level(bits)[0] == level, f"code {code:03b} maps to {tx.gray_level(bits)[0]}")
    for constellation, width in common.BITS_PER_CELL.items():
        words = (np.arange(1 << width)[:, None] >> (width - 1 - np.arange(width))) & 1
        cells = tx.map_cells(words, constellation)
        check(abs(np.mean(np.abs(cells) ** 2) - 1.0) < 1e-12, f"{constellation} not unit power")
        check(np.all(np.sign(cells.real) == 2 * words[:, 0] - 1), f"{constellation} y0 is not Re sign")
        check(np.all(np.sign(cells.imag) == 2 * words[:, 1] - 1), f"{constellation} y1 is not Im sign")


@case
def test_soft_metrics_closed_form():
    # Closed forms of the chapter, section 3.3.2, for 8-ASK against the recursion
    rng = np.random.default_rng(3)
    z = (rng.uniform(-1.4, 1.4, 4000) + 1j * rng.uniform(-1.4, 1.4, 4000))
    csi = rng.integers(0, 256, 4000)
    soft = rx.soft_metrics(z * common.CELL_UNIT, csi, "64qam")
    for axis, component in enumerate((z.real, z.imag)):
        r = component * np.sqrt(42.0)
        closed = (r, -np.abs(r) + 4, -np.abs(np.abs(r) - 4) + 2)
        for m, metric in enumerate(closed):
            expected = np.clip(np.floor(4 * metric * csi / 64 + 0.5), -15, 15)
            got = soft[:, axis + 2 * m]
            check(np.max(np.abs(got - expected)) <= 0, f"axis {axis} bit {m} differs")

    # Noiseless cells at CSI 64 decide every bit right
    for constellation, width in common.BITS_PER_CELL.items():
        words = rng.integers(0, 2, (500, width))
        cells = tx.map_cells(words, constellation)
        soft = rx.soft_metrics(cells * common.CELL_UNIT, 64, constellation)
        check(np.all((soft > 0) == (words == 1)), f"{constellation} hard decisions wrong")
        check(np.all(np.abs(soft) >= 4), f"{constellation} metric below one ASK unit")


# -----------------------------------------------------------------------------
# Outer code
# -----------------------------------------------------------------------------
def _gf_tables():
    exp = np.zeros(512, dtype=np.int64)
    log = np.zeros(256, dtype=np.int64)
    value = 1
    for power in range(255):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= 0x11D
    exp[255:510] = exp[:255]
    return exp, log


def _rs_parity_independent(message):
    exp, log = _gf_tables()

    def multiply(a, b):
        return 0 if a == 0 or b == 0 else int(exp[log[a] + log[b]])

    generator = [1]
    for root in range(16):
        factor = [1, int(exp[root])]
        product = [0] * (len(generator) + 1)
        for i, g in enumerate(generator):
            product[i] ^= g
            product[i + 1] ^= multiply(g, factor[1])
        generator = product
    remainder = [0] * 16
    for byte in message:
        feedback = int(byte) ^ remainder[0]
        remainder = remainder[1:] + [0]
        for i in range(16):
            remainder[i] ^= multiply(feedback, generator[i + 1])
    return np.array(remainder, dtype=np.uint8)


@case
def test_rs_against_independent_encoder():
    rng = np.random.default_rng(11)
    for _ in range(5):
        packet = rng.integers(0, 256, 188).astype(np.uint8)
        codeword = tx.rs_encode(packet)
        check(codeword.size == 204 and np.array_equal(codeword[:188], packet), "not systematic")
        check(np.array_equal(codeword[188:], _rs_parity_independent(packet)), "parity differs")


@case
def test_rs_decoder_limits():
    rng = np.random.default_rng(12)
    for errors in range(0, 9):
        packet = rng.integers(0, 256, 188).astype(np.uint8)
        codeword = tx.rs_encode(packet)
        noisy = codeword.copy()
        where = rng.choice(204, errors, replace=False)
        noisy[where] ^= rng.integers(1, 256, errors).astype(np.uint8)
        data, corrected = outer.rs_decode(noisy)
        check(corrected == errors and np.array_equal(data, packet), f"{errors} errors not corrected")
    flagged = 0
    for _ in range(20):
        packet = rng.integers(0, 256, 188).astype(np.uint8)
        noisy = tx.rs_encode(packet)
        where = rng.choice(204, 12, replace=False)
        noisy[where] ^= rng.integers(1, 256, 12).astype(np.uint8)
        data, corrected = outer.rs_decode(noisy)
        flagged += corrected < 0
    check(flagged == 20, f"only {flagged} of 20 words with 12 errors flagged")


@case
def test_forney_round_trip():
    rng = np.random.default_rng(13)
    stream = rng.integers(0, 256, 204 * 40).astype(np.uint8)
    interleaved = tx.forney_interleave(stream)
    for branch in (0, 5, 11):
        position = 204 * 20 + branch
        check(interleaved[position + branch * 204] == stream[position], f"branch {branch} delay wrong")
    out = outer.forney_deinterleave(interleaved)
    check(np.array_equal(out[2244:], stream[:-2244]), "deinterleaver does not undo the interleaver")


# -----------------------------------------------------------------------------
# Inner code
# -----------------------------------------------------------------------------
def _outer_bits(packets, prefix_bits, corrupt=(), flip=(), cut=None):
    # Transmitted outer stream from interleaver byte 2244 on, as the air carries it.
    # Sync bytes of the packets in corrupt become 0x57, those in flip are
    # inverted, and cut = (packet, bits) removes bits from the middle of a packet.
    seed = tables.load_tables(CASES).dispersal_seed
    sent = tx.make_packets(packets, 5)
    coded = np.concatenate([tx.rs_encode(p) for p in tx.energy_dispersal(sent, seed)])
    stream = tx.forney_interleave(coded)[tx.PREROLL_BYTES:].copy()
    for packet in corrupt:
        stream[packet * common.CODEWORD_BYTES] ^= 0x10
    for packet in flip:
        stream[packet * common.CODEWORD_BYTES] ^= 0xFF
    bits = common.bytes_to_bits(stream)
    if cut is not None:
        middle = cut[0] * outer.PACKET_BITS + outer.PACKET_BITS // 2
        bits = np.concatenate([bits[:middle], bits[middle + cut[1]:]])
    bits = np.concatenate([np.zeros(prefix_bits, dtype=np.uint8), bits])
    return sent, bits, seed


def _outer_sequences(sent, decoded):
    sequences = []
    for packet in decoded:
        number = int.from_bytes(bytes(packet["data"][1:5]), "big")
        check(not packet["error"] and np.array_equal(packet["data"], sent[number]),
              f"packet {number} wrong or flagged")
        sequences.append(number)
    check(sequences == sorted(set(sequences)), "packets repeated or out of order")
    return sequences


@case
def test_outer_sync_rules():
    # Air packet q carries the sync byte of codeword q + 11, so an inverted
    # sync byte sits on q = 5 mod 8. The lock comes on air packet confirm - 1,
    # the counter is confirmed on q = 13, and output starts at the first
    # group start at or after both the fill and the confirmation.
    for confirm in (1, 3, 8):
        sent, bits, seed = _outer_bits(64, 1000)
        sequences = _outer_sequences(sent, outer.decode_stream(bits, seed, confirm))
        lock = max(confirm, 1) - 1
        first = -(-max(lock + 11, 13) // 8) * 8
        check(sequences and sequences[0] == first,
              f"confirm {confirm}: output starts at packet {sequences[:1]}, expected {first}")
        check(sequences == list(range(first, first + len(sequences))), "gap in the output")
        check(sequences[-1] == 52, f"confirm {confirm}: output stops at {sequences[-1]}")

    # Missed sync bytes keep the phase, and every packet leaves, RS correcting
    # the sync byte
    sent, bits, seed = _outer_bits(96, 0, corrupt=range(40, 60))
    sequences = _outer_sequences(sent, outer.decode_stream(bits, seed, 3, 3, 0x80))
    check(sequences == list(range(16, 85)), f"missed sync bytes broke the output: {sequences}")

    # sync_hold 1 loses sync on the fourth packet with no sync byte. Lock came
    # on air packet 2, so the fourth miss on air packet 43 is packet 41 of it.
    sent, bits, seed = _outer_bits(96, 0, corrupt=(40, 41, 42, 43))
    segments = outer.lock_segments(outer.bytes_at_every_bit(bits), 3, 3, 1)
    check(len(segments) == 2 and len(segments[0].starts) == 41,
          f"loss and relock wrong: {[len(segment.starts) for segment in segments]}")
    sequences = _outer_sequences(sent, outer.decode_stream(bits, seed, 3, 3, 1))
    check(sequences == list(range(16, 43)) + list(range(64, 85)),
          f"packets around the loss wrong: {sequences}")

    # Once the counter is confirmed, a 0xB8 where 0x47 is due is a miss, so
    # three misses and an unexpected 0xB8 on air packet 43 (not a group
    # start) lose sync at sync_hold 1 as four misses do
    sent, bits, seed = _outer_bits(96, 0, corrupt=(40, 41, 42), flip=(43,))
    segments = outer.lock_segments(outer.bytes_at_every_bit(bits), 3, 3, 1)
    check(len(segments) == 2 and len(segments[0].starts) == 41,
          f"an unexpected 0xB8 counted as a sync byte: "
          f"{[len(segment.starts) for segment in segments]}")

    # A lock on data bytes is never confirmed, so nothing leaves
    rng = np.random.default_rng(3)
    noise = rng.integers(0, 2, 40 * outer.PACKET_BITS).astype(np.uint8)
    check(outer.decode_stream(noise, seed, 1) == [], "packets from a lock on noise")


@case
def test_outer_move():
    # Slips with no restart mark, taken from the middle of air packet 40. Air
    # packet q carries the sync byte of codeword q + 11, 0xB8 on q = 5 mod 8,
    # and lock comes on air packet 2, so the output codeword at the kept byte
    # of air packet q is codeword q. Packet 0 of the new phase is the first air
    # packet after the slip, g the index of its first group start. By section
    # 3.4 of the outer decoder datasheet the new phase is confirmed on packet
    # k0 = max(g + 8, C - 1) and sync moves on packet m = k0 + O - 1, at most
    # n = max(15, C - 1) + O - 1.
    confirm = 3
    hold = 0x80

    def segments_of(bits, other):
        return outer.lock_segments(outer.bytes_at_every_bit(bits), confirm, other, hold)

    # 600 bits put the new phase 600 bits ahead, so its sync bytes fall 1032
    # bits after the kept ones. The kept packet in progress at the move is cut
    # to 129 bytes and its codeword discarded. Codewords 40 (cut in its last
    # air packet) up to move + 10 hold bytes of the dead alignment and are
    # flagged, codeword move + 11 is the first one wholly of the new phase,
    # and codeword move - 1 (the cut one) alone never leaves.
    sent, bits, seed = _outer_bits(96, 0, cut=(40, 600))
    first_new, g = 41, 4
    for other in (3, 8):
        k0 = max(g + 8, confirm - 1)
        m = k0 + other - 1
        bound = max(15, confirm - 1) + other - 1
        move = first_new + m
        segments = segments_of(bits, other)
        check(len(segments) == 1, f"fraction, sync_other {other}: sync not kept, "
              f"{len(segments)} locks")
        segment = segments[0]
        check(segment.moves == [(move - 2, False)] and
              segment.starts[move - 2] == move * outer.PACKET_BITS - 600 and
              segment.lengths[move - 3] == 129,
              f"fraction, sync_other {other}: move {segment.moves}, expected on air packet "
              f"{move} with the packet before it cut to 129 bytes")
        decoded = outer.decode_stream(bits, seed, confirm, other, hold)
        good = [packet for packet in decoded if not packet["error"]]
        sequences = _outer_sequences(sent, good)
        resume = move + 11
        check(sequences == list(range(16, 40)) + list(range(resume, 85)),
              f"fraction, sync_other {other}: correct packets {sequences}, expected a "
              f"return at {resume}")
        flagged = len(decoded) - len(good)
        check(flagged == (move - 1 - 40) + 11,
              f"fraction, sync_other {other}: {flagged} flagged, expected {move - 30}")
        never_left = resume - 40 - flagged
        check(m <= bound and never_left == 1 and never_left <= -(-600 // outer.PACKET_BITS) + 1,
              f"fraction, sync_other {other}: first correct codeword on packet {m} "
              f"(bound {bound}), {never_left} packets never left")

    # Whole packets keep the bit position. The first 0xB8 of the new phase
    # off the kept group start rephases the kept entry and the next one eight
    # packets later confirms it, so sync moves at the kept position on packet
    # m. Codewords 40 to 51 straddle the slip and are flagged, except that
    # codeword 51, whose sync byte is the last before the slip, holds 9 bytes
    # of its own on branch 0 and the rest of codeword 51 + slipped. With equal
    # sync bytes that is 8 errors, so RS decodes it as the later codeword.
    # That codeword and those of the new phase up to the one that leaves at
    # the move are correct for RS but descrambled at the old group phase. The
    # model leaves out the doubt flags of section 3.6 that mark them, so they
    # leave unflagged and wrong. The generator is reloaded at the next group
    # start of the new counter, and from there every packet is correct.
    for slipped in (3, 5):
        sent, bits, seed = _outer_bits(96, 0, cut=(40, slipped * outer.PACKET_BITS))
        first_new = 41 + slipped
        g = (5 - first_new) % 8
        k0 = max(g + 8, confirm - 1)
        m = k0 + 3 - 1
        bound = max(15, confirm - 1) + 3 - 1
        move = first_new + m
        segments = segments_of(bits, 3)
        check(len(segments) == 1 and segments[0].moves == [(move - slipped - 2, True)],
              f"{slipped} packets: move {[segment.moves for segment in segments]}, expected "
              f"at the kept byte of air packet {move}")
        decoded = outer.decode_stream(bits, seed, confirm, 3, hold)
        numbers = [int.from_bytes(bytes(packet["data"][1:5]), "big") for packet in decoded]
        correct = [number for number, packet in zip(numbers, decoded) if not packet["error"]
                   and number < len(sent) and np.array_equal(packet["data"], sent[number])]
        resume = 8 * -(-(move + 1) // 8)
        check(correct == list(range(16, 40)) + list(range(resume, 85)),
              f"{slipped} packets: correct packets {correct}, expected a return at {resume}")
        decoded_later = int((51 + slipped) % 8 != 0)
        flagged = sum(packet["error"] for packet in decoded)
        wrong = len(decoded) - flagged - len(correct)
        expected_wrong = resume - (first_new + 11) + decoded_later
        check(flagged == 12 - decoded_later and wrong == expected_wrong,
              f"{slipped} packets: {flagged} flagged and {wrong} wrong, expected "
              f"{12 - decoded_later} and {expected_wrong}")
        never_left = (first_new + 11) - 40 - 12
        check(m <= bound and never_left == slipped and never_left <= slipped + 1,
              f"{slipped} packets: move on packet {m} (bound {bound}), {never_left} packets "
              f"never left")


@case
def test_conv_encoder_independent():
    rng = np.random.default_rng(14)
    bits = rng.integers(0, 2, 500).astype(np.uint8)
    register = [0] * 7
    expected_x, expected_y = [], []
    for bit in bits:
        register = [int(bit)] + register[:6]
        word = int("".join(str(b) for b in register), 2)
        expected_x.append(bin(word & 0o171).count("1") & 1)
        expected_y.append(bin(word & 0o133).count("1") & 1)
    x, y = tx.conv_encode(bits)
    check(np.array_equal(x, expected_x) and np.array_equal(y, expected_y), "encoder differs")
    serial = tx.puncture(x, y, "3/4")
    check(np.array_equal(serial[:4], [x[0], y[0], y[1], x[2]]), "3/4 order is not X1 Y1 Y2 X3")


@case
def test_viterbi_noiseless_every_rate():
    rng = np.random.default_rng(15)
    bits = rng.integers(0, 2, 4200).astype(np.uint8)
    for rate in common.PUNCTURE:
        x, y = tx.conv_encode(bits)
        serial = tx.puncture(x, y, rate)
        pairs, erasures = viterbi.depuncture(15.0 * (2.0 * serial - 1.0), rate)
        decoded = viterbi.viterbi_decode(pairs, erasures)
        check(np.array_equal(decoded[:-40], bits[:decoded.size - 40]), f"rate {rate} decode errors")


@case
def test_viterbi_ber_sanity():
    rng = np.random.default_rng(16)
    steps = 30000
    bits = rng.integers(0, 2, steps).astype(np.uint8)
    x, y = tx.conv_encode(bits)
    ebn0_db = 3.0
    sigma = np.sqrt(1.0 / (2 * 0.5 * 10 ** (ebn0_db / 10)))
    received = (2.0 * np.stack([x, y], axis=1) - 1.0) + sigma * rng.standard_normal((steps, 2))
    soft = np.clip(np.floor(4 * received + 0.5), -15, 15)
    decoded = viterbi.viterbi_decode(soft)
    coded_ber = np.mean(decoded[:-50] != bits[:-50])
    raw_ber = np.mean((received > 0) != np.stack([x, y], axis=1))
    print(f"    rate 1/2 at Eb/N0 {ebn0_db} dB: raw BER {raw_ber:.2e}, decoded BER {coded_ber:.2e}")
    check(raw_ber > 0.01, "channel too clean for the check")
    check(coded_ber < 2e-3, f"decoded BER {coded_ber:.2e} above 2e-3")


# -----------------------------------------------------------------------------
# Transmitter to receiver
# -----------------------------------------------------------------------------
def _loopback(symbols, **settings):
    channel = {key: settings.pop(key) for key in ("cn_db", "echoes", "carrier_offset",
                                                  "lead_samples") if key in settings}
    config = tx.TxConfig(tables_dir=CASES, payload_seed=settings.pop("payload_seed", 7), **settings)
    frame = tx.transmit(config, symbols, noise_seed=21, **channel)
    result = rx.Receiver(config).run(frame["samples"], channel.get("lead_samples", 0))
    packets = result["packets"]
    sequences = [int.from_bytes(bytes(p["data"][1:5]), "big") for p in packets]
    good = [not p["error"] and s < len(frame["packets"]) and np.array_equal(p["data"], frame["packets"][s])
            for p, s in zip(packets, sequences)]
    return frame, result, packets, sequences, good


def _expect_all_packets(symbols, minimum, **settings):
    mer_floor = settings.pop("mer_floor", None)
    frame, result, packets, sequences, good = _loopback(symbols, **settings)
    print(f"    {len(packets)} packets, {sum(good)} correct, MER {result['mer_db']:.2f} dB")
    check(len(packets) >= minimum, f"only {len(packets)} packets, expected at least {minimum}")
    check(all(good), f"{len(good) - sum(good)} packets wrong or flagged")
    check(sequences == list(range(sequences[0], sequences[0] + len(sequences))),
          "packets out of order or missing")
    check(sequences[0] % 8 == 0, "output does not start at a group")
    if mer_floor is not None:
        check(result["mer_db"] >= mer_floor, f"MER {result['mer_db']:.2f} dB below {mer_floor}")
    return result


@case
def test_loopback_2k_qpsk_noiseless():
    result = _expect_all_packets(48, 24, mode="2k", guard="1/4", bandwidth=8,
                                 constellation="qpsk", rate="1/2", mer_floor=55.0)
    frame_rows = list(np.flatnonzero(result["frame_index"] % 68 == 0))
    check(result["tps_frame_starts"] == frame_rows,
          f"TPS sync at rows {result['tps_frame_starts']}, frames start at {frame_rows}")


@case
def test_tps_layout():
    config = tx.TxConfig(tables_dir=CASES, tps_first_frame=2)
    layout = config.tables.tps_layout
    generator = layout["generator"]

    # The generator divides x^127 + 1, so the code is cyclic
    remainder = 1 << 127 | 1
    while remainder.bit_length() >= 15:
        remainder ^= generator << (remainder.bit_length() - 15)
    check(remainder == 0, "parity generator does not divide x^127 + 1")

    # Fields stay inside s17 to s53 and do not overlap
    used = np.zeros(68, dtype=int)
    for name, (first, width, _) in layout["fields"].items():
        used[first:first + width] += 1
    check(used.max() == 1 and used[1:68].sum() <= 67, "TPS fields overlap")

    # Every frame is a codeword and every one- and two-bit error shows
    for frame in range(4):
        bits = tx.tps_bits(config, frame)
        check(tx.tps_syndrome(bits, generator) == 0, f"frame {frame} is not a codeword")
        check(tx.tps_field(bits, layout, "frame_number") == (frame + 2) % 4, "frame number")
    bits = tx.tps_bits(config, 0)
    for first in range(1, 68):
        for second in range(first, 68):
            damaged = bits.copy()
            damaged[first] ^= 1
            if second != first:
                damaged[second] ^= 1
            check(tx.tps_syndrome(damaged, generator) != 0, f"error at s{first}, s{second} unseen")


@case
def test_loopback_2k_qpsk_awgn():
    _expect_all_packets(48, 24, mode="2k", guard="1/4", bandwidth=8, constellation="qpsk",
                        rate="1/2", cn_db=6.0)


@case
def test_loopback_2k_64qam_noiseless():
    _expect_all_packets(24, 60, mode="2k", guard="1/4", bandwidth=8, constellation="64qam",
                        rate="2/3", mer_floor=55.0)


@case
def test_loopback_2k_64qam_awgn_mer():
    config = dict(mode="2k", guard="1/4", bandwidth=8, constellation="64qam", rate="2/3")
    cn_db = 22.0
    result = _expect_all_packets(24, 60, cn_db=cn_db, **config)

    # Noise per bin is the mean cell power over C/N, and the estimate adds its
    # own share: pilot scaling (3/4)^2, linear time weights and the squared
    # taps of each carrier's set-0 window
    model_config = tx.TxConfig(tables_dir=CASES, payload_seed=7, **config)
    frame = tx.build_cells(model_config, 4)
    carriers = np.arange(common.K["2k"])
    start = np.clip(carriers // 3 - 7, 0, (common.K["2k"] - 1) // 3 - 15)
    taps = rx.Receiver(model_config).interp_taps()[0][carriers - 3 * start]
    weights = np.mean([(d / 4) ** 2 + (1 - d / 4) ** 2 for d in range(1, 5)])
    gain = (3 / 4) ** 2 * weights * np.mean(np.sum(taps ** 2, axis=1))
    expected = (cn_db - 10 * np.log10(np.mean(np.abs(frame["cells"]) ** 2))
                - 10 * np.log10(1 + gain))
    check(abs(result["mer_db"] - expected) < 0.5,
          f"MER {result['mer_db']:.2f} dB, expected {expected:.2f} dB within 0.5 dB")


@case
def test_true_mer_synthetic():
    # Cells through a known echo, gain and delay with noise of known power.
    # The true MER must equal the MER of that noise on the weighted cells, and
    # the per-carrier MER the noise seen through each carrier's channel.
    config = tx.TxConfig(tables_dir=CASES, mode="2k", constellation="64qam", rate="2/3")
    built = tx.build_cells(config, 48)
    cells, types = built["cells"], built["types"]
    echoes = [(461, 0.8, 0.3)]
    shape = rx.echo_shape("2k", echoes)
    frequencies = np.arange(common.K["2k"]) - (common.K["2k"] - 1) // 2
    rng = np.random.default_rng(11)
    noise = 0.01 * (rng.standard_normal(cells.shape) + 1j * rng.standard_normal(cells.shape))
    gains = 1.3 * np.exp(1j * rng.uniform(-np.pi, np.pi, cells.shape[0]))
    delays = rng.uniform(-3.0, 3.0, cells.shape[0])
    channel = gains[:, None] * shape * np.exp(2j * np.pi * np.outer(delays, frequencies) / 2048)
    received = channel * cells + noise
    measured = rx.true_measurement(received, cells, types, shape, "2k")

    data = types == 0
    wanted = channel[data] * cells[data]
    expected = 10 * np.log10(np.sum(np.abs(wanted) ** 2) / np.sum(np.abs(noise[data]) ** 2))
    seen = rx.mer_db(measured["sums"])
    print(f"    true MER {seen:.3f} dB, expected {expected:.3f} dB")
    check(abs(seen - expected) < 0.02, f"true MER {seen:.3f} dB, expected {expected:.3f} dB")

    ratio = np.where(data, np.abs(noise) ** 2 / np.abs(channel) ** 2, np.nan)
    per_carrier = rx.carrier_mer_db(measured["cell_error"])
    reference = rx.carrier_mer_db(ratio)
    check(np.array_equal(np.isnan(per_carrier), np.isnan(reference)),
          "per-carrier MER measured on other carriers")

    # The fitted channel is off by about 10^-4, which moves a single carrier
    # through its product with the noise but not the mean over carriers
    difference = per_carrier - reference
    bias, spread = np.nanmean(difference), np.sqrt(np.nanmean(difference ** 2))
    print(f"    per-carrier MER against the known noise: mean {bias:+.4f} dB, rms {spread:.4f} dB")
    check(abs(bias) < 0.01 and spread < 0.05,
          f"per-carrier MER {bias:+.4f} dB mean, {spread:.4f} dB rms from the known noise")
    noise_db = 10 * np.log10(np.mean(measured["noise"][:, 0] / measured["noise"][:, 1]))
    known_db = 10 * np.log10(2e-4 / np.mean(np.abs(channel) ** 2))
    check(abs(noise_db - known_db) < 0.05, f"noise {noise_db:.3f} dB against {known_db:.3f} dB")


@case
def test_true_mer_loopback():
    # Transmitter and receiver through an echo at 25 dB C/N. The model's
    # noise per bin is the mean cell power over C/N, so the true MER of the
    # data cells, weighted by |H|^2, follows from the echo alone.
    config = dict(mode="2k", guard="1/4", bandwidth=8, constellation="64qam", rate="2/3")
    echoes = [(300, 0.5 + 0.2j)]
    cn_db = 25.0
    frame, result, _, _, good = _loopback(24, cn_db=cn_db, echoes=echoes, **config)
    check(all(good), "packets lost through the echo")
    model_config = tx.TxConfig(tables_dir=CASES, payload_seed=7, **config)
    measured = rx.true_mer(result, model_config, echoes)
    valid = result["valid"]
    seen = rx.mer_db(measured["sums"][valid])
    cells = frame["cells"]
    data = frame["types"] == 0
    shape = np.abs(rx.echo_shape("2k", echoes)) ** 2
    signal = np.mean(np.where(data, np.abs(cells) ** 2 * shape, 0.0)) / np.mean(data)
    expected = cn_db + 10 * np.log10(signal / np.mean(np.abs(cells) ** 2))
    readout = result["mer_db"]
    print(f"    true MER {seen:.2f} dB, expected {expected:.2f} dB, model readout {readout:.2f} dB")
    check(abs(seen - expected) < 0.15, f"true MER {seen:.2f} dB, expected {expected:.2f} dB")


@case
def test_estimate_noise_gain():
    # The closed form of the equalizer datasheet against the model's own
    # estimator run on noise alone, for every set and both modes
    rng = np.random.default_rng(3)
    symbols = 128
    for mode in ("2k", "8k"):
        config = tx.TxConfig(tables_dir=CASES, mode=mode)
        receiver = rx.Receiver(config)
        taps = receiver.interp_taps()
        carriers = np.arange(common.K[mode])
        for selected, span in enumerate([0] + [limit + 1 for limit in rx.INTERP_THRESHOLDS]):
            check(rx.interp_set(0, span) == selected, f"span {span} does not select set {selected}")
            expected = rx.set_noise_gain(taps[selected], mode, receiver.cp, receiver.tps)
            noise = (rng.standard_normal((symbols, carriers.size))
                     + 1j * rng.standard_normal((symbols, carriers.size))) / np.sqrt(2)
            _, grid_values, valid = receiver.time_interpolate(noise, 0)
            estimate = receiver.frequency_interpolate(grid_values, 0, span)
            power = []
            for row in np.flatnonzero(valid):
                data = (carriers - 3 * (row % 4)) % 12 != 0
                data[receiver.cp] = False
                data[receiver.tps] = False
                power.append(np.mean(np.abs(estimate[row, data]) ** 2))
            seen = float(np.mean(power))
            print(f"    {mode} set {selected}: noise gain {seen:.4f}, closed form {expected:.4f}")
            check(abs(seen / expected - 1) < 0.03,
                  f"{mode} set {selected}: noise gain {seen:.4f} against {expected:.4f}")


@case
def test_estimate_noise_registers():
    # The model's EST_NOISE fields against those that gen_interp.py writes
    # for the firmware, mode by mode and set by set
    with open(os.path.join(CASES, "interp_noise.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip() and not line.startswith("//")]
    check(len(words) == 8, f"interp_noise.hex holds {len(words)} words, expected 8")
    for number, mode in enumerate(("2k", "8k")):
        receiver = rx.Receiver(tx.TxConfig(tables_dir=CASES, mode=mode))
        taps = receiver.interp_taps()
        for selected in range(4):
            gain = rx.set_noise_gain(taps[selected], mode, receiver.cp, receiver.tps)
            db, scale = rx.noise_correction(gain)
            word = words[4 * number + selected]
            check((word >> 16, word & 0xFFFF) == (scale, db),
                  f"{mode} set {selected}: model {scale:#06x} {db}, table {word:#010x}")


@case
def test_post_viterbi_ber_measure():
    config = dict(mode="2k", guard="1/4", bandwidth=8, constellation="64qam", rate="2/3")
    rates = []
    for cn_db in (None, 15.0):
        frame, result, packets, _, good = _loopback(20, cn_db=cn_db, **config)
        model_config = tx.TxConfig(tables_dir=CASES, payload_seed=7, **config)
        ber, errors, count = rx.post_viterbi_ber(result, model_config)
        print(f"    C/N {cn_db}: post-Viterbi BER {ber:.2e} ({errors} of {count})")
        rates.append(ber)
    check(rates[0] == 0.0, "noiseless run has bit errors")
    check(0.0 < rates[1] < 0.05, f"BER {rates[1]:.2e} at 15 dB is outside 0 to 0.05")


@case
def test_loopback_echo_and_offsets():
    # 0 dB echo at 90% of the guard, carrier offset, 7 MHz channel
    _expect_all_packets(40, 16, mode="2k", guard="1/4", bandwidth=7, constellation="16qam",
                        rate="1/2", echoes=[(461, 1.0)], carrier_offset=-2.37,
                        lead_samples=900, mer_floor=55.0)


@case
def test_tracking_loops():
    # Drift of 0.002 spacing a symbol from 2.3 spacings and a 40 ppm slow
    # sampling clock leave the block receiver behind, and the loops follow
    config = tx.TxConfig(tables_dir=CASES, payload_seed=7)
    period = config.nu + config.ng
    frame = tx.transmit(config, 72, cn_db=30.0, carrier_offset=2.3, drift=0.002 / period,
                        sampling_ppm=40.0, noise_seed=5)
    receiver = rx.Receiver(config)
    receiver.track = True
    result = receiver.run(frame["samples"])
    packets = result["packets"]
    good = [not p["error"] and np.array_equal(p["data"], frame["packets"][
        int.from_bytes(bytes(p["data"][1:5]), "big")]) for p in packets]
    # Last 20 symbols: the NCO against the drifting offset, the window step
    # against 1/(1 + 40e-6)
    log = np.array(receiver.loop_log[-20:])
    offset = receiver.acquired_offset + log[:, 1]
    expected = 2.3 + 0.002 * log[:, 0] * (1.0 + 40e-6) / period
    step = np.mean(log[:, 2]) - 1.0
    print(f"    {len(packets)} packets, {sum(good)} correct, MER {result['mer_db']:.2f} dB, "
          f"carrier error {np.max(np.abs(offset - expected)):.4f} spacings, step {step:.3e}")
    check(len(packets) >= 30 and all(good), "tracking receiver lost packets")
    check(np.max(np.abs(offset - expected)) < 0.02, "carrier loop behind the drift")
    check(abs(step + 40e-6) < 5e-6, f"sampling step {step:.3e}, expected -4.0e-05")


@case
def test_capture_files_round_trip():
    config = tx.TxConfig(mode="2k", guard="1/8", bandwidth=6, constellation="qpsk", rate="3/4",
                         tables_dir=os.path.relpath(CASES), payload_seed=9)
    frame = tx.transmit(config, 40, cn_db=15.0, dc_offset=37.0)
    with tempfile.TemporaryDirectory() as directory:
        prefix = os.path.join(directory, "capture")
        tx.write_capture(prefix, frame["samples"], frame["sidecar"])
        check(os.path.getsize(prefix + ".bin") == 2 * frame["samples"].size, "bin size wrong")
        result = rx.receive(prefix + ".bin")
    packets = result["packets"]
    good = [not p["error"] and np.array_equal(p["data"], frame["packets"][int.from_bytes(bytes(p["data"][1:5]), "big")])
            for p in packets]
    print(f"    {len(packets)} packets, {sum(good)} correct")
    check(len(packets) >= 20 and all(good), "capture round trip lost packets")


@case
def test_decode_at_windows():
    # Windows that move by 60 samples inside the guard every ten symbols,
    # through a 0 dB echo at 250 samples, and segmented Viterbi against one pass
    config = tx.TxConfig(mode="2k", guard="1/4", bandwidth=8, constellation="16qam", rate="1/2",
                         tables_dir=CASES, payload_seed=7)
    period = config.nu + config.ng
    frame = tx.transmit(config, 60, cn_db=30.0, echoes=[(250, 1.0)], carrier_offset=0.3,
                        lead_samples=900)
    starts = {s: 900 + s * period + config.ng - (100 if (s // 10) % 2 else 40)
              for s in range(2, 58)}
    result = rx.decode_at_windows(rx.Receiver(config), frame["samples"], starts, 900)
    sent = tx.build_cells(config, 60)["bits"]
    decoded = result["decoded_bits"][:-128]
    first = result["first_bit"]
    errors = int(np.count_nonzero(decoded != sent[first:first + decoded.size]))
    flagged = sum(p["error"] for p in result["packets"])
    print(f"    {decoded.size} bits, {errors} wrong, {len(result['packets'])} packets, "
          f"{flagged} flagged, extent {result['extent']}, set {result['interp_set']}")
    check(errors == 0 and flagged == 0 and len(result["packets"]) >= 60, "decode lost bits")
    check(result["extent"][0] <= 0 <= 250 <= result["extent"][1] <= 260, "extent misses the echo")

    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 30000)
    x, y = tx.conv_encode(bits)
    pairs = np.stack([2.0 * x - 1.0, 2.0 * y - 1.0], axis=1) + rng.normal(0, 0.9, (bits.size, 2))
    erasures = np.zeros_like(pairs, dtype=bool)
    segmented = rx.viterbi_segments(pairs, erasures)
    single = viterbi.viterbi_decode(pairs, erasures, start_state=None)
    check(np.array_equal(segmented[:-64], single[:-64]), "segmented Viterbi differs")


# -----------------------------------------------------------------------------
# Doppler readout
# -----------------------------------------------------------------------------
@case
def test_doppler_readout_curve():
    spreads = np.linspace(0, 12400, 125)
    back = doppler_readout.spread_of_loss(doppler_readout.loss_of_spread(spreads))
    check(np.max(np.abs(back - spreads)) < 0.01, "inverse of q misses the spread")
    x = 2 * np.pi * 100 / 2 ** 16
    first_order = 1.5 * x ** 2 / doppler_readout.loss_of_spread(100)
    check(abs(first_order - 1) < 0.01, f"q at small spread is {first_order:.4f} of 3/2·(2πx)^2")
    check(12500 <= doppler_readout.SPREAD_TOP < 12600, "range does not end near 12,500")
    check(doppler_readout.spread_of_loss(-0.01)[0] == 0, "a stronger lag-2 sum does not read 0")

    # Readout table of the tracking datasheet, section 6.5, 5 % and 95 % points
    table = {("2k", 0.0): (0, 336), ("2k", 45.0): (339, 1011), ("2k", 100.0): (1541, 1982),
             ("2k", 180.0): (2995, 3421), ("8k", 45.0): (2997, 3432)}
    found = doppler_readout.spec_figures()
    for key, points in table.items():
        check(np.allclose(found[key], points, atol=2), f"{key} reads {found[key]}, table {points}")


@case
def test_doppler_readout_jakes():
    # Sums of 32 draws of two equal paths, so that the channel's own scatter
    # stays well inside the limit of a single reading
    for mode, hertz, cn_db in (("2k", 0.0, 15.0), ("2k", 45.0, 30.0), ("2k", 100.0, 30.0),
                               ("2k", 180.0, 30.0), ("8k", 0.0, 30.0), ("8k", 45.0, 30.0)):
        channels = [doppler_readout.synthetic_pilots(mode, hertz, cn_db, 258, seed)
                    for seed in range(100, 132)]
        spread = doppler_readout.pooled_readout(channels, 8)
        seen = doppler_readout.hertz_of_spread(mode, spread)
        print(f"    {mode} {hertz:5.1f} Hz {cn_db:4.1f} dB reads {spread:6.0f} ({seen:5.1f} Hz)")
        check(abs(seen - hertz) <= doppler_readout.reading_limit(hertz),
              f"{mode} {hertz} Hz reads {seen:.1f} Hz")
        if hertz == 0.0:
            check(spread < doppler_readout.MODERATE_ENTER, f"{mode} static reads {spread:.0f}")


def main():
    started = time.time()
    for name, function in list(globals().items()):
        if name.startswith("test_") and callable(function):
            function()
    passed = sum(1 for _, ok, _ in RESULTS if ok)
    failed = len(RESULTS) - passed
    for name, ok, message in RESULTS:
        if not ok:
            print(f"failed: {name}: {message}")
    print(f"run time {time.time() - started:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
