# =============================================================================
# outer_ref.py : transmitter chain and expected output of the outer decoder
# =============================================================================

import numpy as np
import reedsolo

CODEWORD_BYTES = 204
PACKET_BYTES = 188
PACKET_BITS = CODEWORD_BYTES * 8
PARITY_BYTES = 16
T = 8
GROUP = 8
BRANCHES = 12
BRANCH_DEPTH = 17
DEINTERLEAVER_PACKETS = (BRANCHES - 1) * BRANCH_DEPTH * BRANCHES // CODEWORD_BYTES  # 11
FORNEY_DELAY = DEINTERLEAVER_PACKETS * CODEWORD_BYTES
SYNC = 0x47
SYNC_INVERTED = 0xB8
TEI = 0x80
RUN_MAX = 15
OTHER_MAX = 15
HOLD_PACKETS_PER_LSB = 4

CODEC = reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)


# -----------------------------------------------------------------------------
# Energy dispersal
# -----------------------------------------------------------------------------
def dispersal_bytes(seed, count):
    # Stage i + 1 holds seed bit i. Output is stage 14 xor stage 15, shifted
    # into stage 1. The first bit of each byte goes to the MSB.
    stages = [(seed >> i) & 1 for i in range(15)]
    out = []
    for _ in range(count):
        value = 0
        for _ in range(8):
            bit = stages[13] ^ stages[14]
            stages = [bit] + stages[:14]
            value = (value << 1) | bit
        out.append(value)
    return out


def group_sequence(seed):
    # 187 bytes for the first packet, then one skipped and 187 used per packet
    return dispersal_bytes(seed, GROUP * PACKET_BYTES - 1)


def prbs_for_byte(sequence, phase, index):
    return sequence[PACKET_BYTES * phase - 1 + index]


# -----------------------------------------------------------------------------
# Transmitter
# -----------------------------------------------------------------------------
def make_packet(rng, sequence_number):
    payload = bytearray(rng.integers(0, 256, size=PACKET_BYTES, dtype=np.uint8).tobytes())
    payload[0] = SYNC
    payload[1:5] = sequence_number.to_bytes(4, "big")
    return bytes(payload)


def scramble(packet, phase, sequence):
    out = bytearray(packet)
    out[0] = SYNC_INVERTED if phase == 0 else SYNC
    for index in range(1, PACKET_BYTES):
        out[index] ^= prbs_for_byte(sequence, phase, index)
    return bytes(out)


def transmit(rng, packets, seed_of_packet, errors):
    # Returns the transport packets, the corrupted codewords and the
    # interleaved byte stream. errors maps a codeword to (position, xor) pairs.
    transport, codewords = [], []
    sequences = {}
    for index in range(packets):
        seed = seed_of_packet(index)
        if seed not in sequences:
            sequences[seed] = group_sequence(seed)
        packet = make_packet(rng, index)
        codeword = bytearray(CODEC.encode(scramble(packet, index % GROUP, sequences[seed])))
        for position, value in errors.get(index, []):
            codeword[position] ^= value
        transport.append(packet)
        codewords.append(bytes(codeword))
    flat = np.frombuffer(b"".join(codewords), dtype=np.uint8)

    # Branch j of the interleaver delays by j x 17 visits, which is 204 j bytes
    stream = np.zeros(flat.size, dtype=np.uint8)
    for position in range(flat.size):
        source = position - CODEWORD_BYTES * (position % BRANCHES)
        stream[position] = flat[source] if source >= 0 else 0
    return transport, codewords, stream


def to_bits(stream):
    return np.unpackbits(np.asarray(stream, dtype=np.uint8))


# -----------------------------------------------------------------------------
# Reed-Solomon reference decision
# -----------------------------------------------------------------------------
def rs_decode(received):
    try:
        message = bytes(CODEC.decode(bytearray(received))[0])
    except reedsolo.ReedSolomonError:
        return True, bytes(received[:PACKET_BYTES]), 0, 0
    encoded = bytes(CODEC.encode(message))
    diff = [a ^ b for a, b in zip(encoded, received)]
    distance = sum(1 for d in diff if d)
    if distance > T:
        return True, bytes(received[:PACKET_BYTES]), 0, 0
    return False, message, distance, sum(bin(d).count("1") for d in diff)


# -----------------------------------------------------------------------------
# Sync search and packet counter
# -----------------------------------------------------------------------------
def group_step(state, inverted):
    # state is (phased, confirmed, count). The first 0xB8 phases the counter,
    # a 0xB8 eight packets later confirms it, any other 0xB8 before that
    # phases it again, and a confirmed counter only counts.
    phased, confirmed, count = state
    count = (count + 1) % GROUP if phased else 0
    if inverted and not confirmed:
        return (True, phased and count == 0, 0)
    return (phased, confirmed, count)


EMPTY_GROUP = (False, False, 0)
GROUP_SHIFT = GROUP - DEINTERLEAVER_PACKETS % GROUP  # 5


def find_locks(bits, confirm, other, hold):
    # Runs the bit-position search and the held sync over one segment that
    # starts with a restart. Returns one (lock bit, packets, lost, moves) per
    # lock. packets lists every packet passed on, as [first bit of its sync
    # byte, counter state seen with its sync byte, doubt tag, last bit taken,
    # sync byte passed without its erase flag], the first being the locking
    # byte. lost tells whether sync was lost, in
    # which case the sync byte of the loss is not passed on, and moves counts
    # the moves to another phase (datasheet section 3.3). The search runs on
    # every bit whether sync is held or not.
    length = len(bits)
    values = np.zeros(length, dtype=np.int32)
    for shift in range(8):
        values[7:] |= bits[7 - shift:length - shift].astype(np.int32) << shift
    sync = (values == SYNC) | (values == SYNC_INVERTED)
    sync[:7] = False
    confirm_limit = max(confirm, 1)
    other_limit = max(other, 1)
    hold_limit = HOLD_PACKETS_PER_LSB * max(hold, 1)

    episodes = []
    entries = [(0, EMPTY_GROUP)] * PACKET_BITS
    held = False
    kept_slot = 0
    counter = EMPTY_GROUP
    packets = []
    lock_bit = 0
    misses = 0
    others = 0
    moves = 0
    seen_misplaced = seen_wrong_start = False
    for n in range(length):
        position = n % PACKET_BITS
        held_before = held
        at_kept = held and n == kept_slot
        if held:
            packets[-1][3] = n

        # Kept position: only the byte the counter expects is a sync byte
        misplaced = False
        if at_kept:
            state = counter
            if state[1]:
                wanted = SYNC_INVERTED if state[2] == GROUP - 1 else SYNC
                expected = values[n] == wanted
                misplaced = values[n] == SYNC_INVERTED and not expected
            else:
                expected = bool(sync[n])
            counter = group_step(state, values[n] == SYNC_INVERTED)
            # Doubtful group phase (datasheet 3.6): both a 0xB8 that the
            # confirmed counter does not expect and a 0x47 at a group start,
            # with no expected 0xB8 of a group start since either
            if state[1] and wanted == SYNC_INVERTED:
                if expected:
                    seen_misplaced = seen_wrong_start = False
                elif values[n] == SYNC:
                    seen_wrong_start = True
            seen_misplaced = seen_misplaced or misplaced
            misses = 0 if expected else misses + 1
            if misses >= hold_limit:
                packets[-1][3] = n - 8
                episodes.append((lock_bit, packets, True, moves))
                held = False
            else:
                packets[-1][3] = n - 8
                packets.append([n - 7, counter, seen_misplaced and seen_wrong_start, n, False])
                kept_slot += PACKET_BITS

        # Search entry of this position
        hit = bool(sync[n]) and not (n < PACKET_BITS and position < 7)
        old = (0, EMPTY_GROUP) if n < PACKET_BITS else entries[position]
        if misplaced:
            # A 0xB8 off the kept group start meets the entry as unconfirmed
            old = (old[0], (old[1][0], False, old[1][2]))
        if hit:
            new = (min(old[0] + 1, RUN_MAX), group_step(old[1], values[n] == SYNC_INVERTED))
        else:
            new = (0, EMPTY_GROUP)
        entries[position] = new
        run_reached = hit and new[0] >= confirm_limit

        if run_reached and not held_before:
            held = True
            lock_bit = n
            kept_slot = n + PACKET_BITS
            counter = new[1]
            packets = [[n - 7, counter, False, n, True]]
            seen_misplaced = seen_wrong_start = False
            misses = 0
            others = 0
            moves = 0
        elif run_reached and held_before and new[1][1] and (not at_kept or new[1][2] != counter[2]):
            others = min(others + 1, OTHER_MAX)
            if held and others >= other_limit:
                # Move: sync, the fill and the deinterleaver contents are
                # kept. A move elsewhere passes the new sync byte and cuts
                # the packet in progress, and clears the doubt, whose sync
                # byte at the kept position has already left.
                counter = new[1]
                misses = 0
                others = 0
                moves += 1
                if not at_kept:
                    kept_slot = n + PACKET_BITS
                    seen_misplaced = seen_wrong_start = False
                    packets.append([n - 7, counter, False, n, True])
    if held:
        episodes.append((lock_bit, packets, False, moves))
    return episodes


def deinterleave(bits, near, packets):
    # Forney deinterleaver over the packets of one lock, branch j delayed by
    # 17 x (11 - j) of its own bytes. Returns, per packet, its output bytes
    # and erase flags, or None where the packet is not whole. A byte never
    # written reads None, so a codeword made from it shows a model fault.
    lines = [[None] * (BRANCH_DEPTH * (BRANCHES - 1 - j)) for j in range(BRANCHES - 1)]
    heads = [0] * (BRANCHES - 1)
    out = []
    for start, _, _, last, fresh in packets:
        count = min(CODEWORD_BYTES, max(0, (last - start - 7) // 8 + 1))
        if start + 8 * count > len(bits):
            count = (len(bits) - start) // 8
        data = []
        for k in range(count):
            offset = start + 8 * k
            value = 0
            for bit in bits[offset:offset + 8]:
                value = (value << 1) | int(bit)
            item = (value, bool(near[offset + 7]) and not (fresh and k == 0))
            branch = k % BRANCHES
            if branch < BRANCHES - 1:
                line = lines[branch]
                item, line[heads[branch]] = line[heads[branch]], item
                heads[branch] = (heads[branch] + 1) % len(line)
            data.append(item)
        out.append((data, count) if count == CODEWORD_BYTES else (None, count))
    return out


# -----------------------------------------------------------------------------
# Expected receiver output for one segment
# -----------------------------------------------------------------------------
def segment_output(bits, start, confirm, other, hold, seed, near=None, removed=None):
    # bits: the segment's received bits, which begin at transmitted bit start.
    # Returns the emitted packets as (transmitted packet index, flagged,
    # bytes), the status sums and the transmitted index of the packet whose
    # sync byte locked, or None. A lock off the packet grid gives index -1.
    # removed is (received offset, bit count) of a slip with no restart mark,
    # so that received offsets from there on stand for later transmitted bits.
    length = len(bits)
    if near is None:
        near = np.zeros(length, dtype=bool)
    emitted = []
    status = {"packets": 0, "bytes": 0, "bits": 0, "uncorrectable": 0}
    # The generator runs on from one group start to the next, so after a
    # move it may pass the length of one group before it is reloaded
    sequence = dispersal_bytes(seed, 2 * GROUP * PACKET_BYTES)
    first_lock = None

    def transmitted(offset):
        if removed is not None and offset >= removed[0]:
            return start + offset + removed[1]
        return start + offset

    def index_of(offset):
        place = transmitted(offset)
        return place // PACKET_BITS if place % PACKET_BITS == 0 else -1

    for lock_bit, packets, lost, moves in find_locks(bits, confirm, other, hold):
        if first_lock is None:
            first_lock = index_of(lock_bit - 7)
        lines = deinterleave(bits, near, packets)

        # Output from the first group start whose bytes all arrived after
        # lock, once the counter is confirmed, then every whole packet
        fill = 0
        emitting = False
        doubt = False
        generator = 0
        for number, (_, state, tag, _, _) in enumerate(packets):
            _, confirmed, count = state
            phase = (count + GROUP_SHIFT) % GROUP
            if confirmed and fill == FORNEY_DELAY and phase == 0:
                emitting = True
            data, written = lines[number]
            fill = min(FORNEY_DELAY, fill + written)
            if not emitting or data is None:
                continue
            received = bytes(value for value, _ in data)
            assert None not in [value for value, _ in data], "codeword of unwritten bytes"
            fail, decoded, corrected, flipped = rs_decode(received)
            # A codeword with more than T bytes from flagged bits is failed
            if sum(1 for _, erase in data if erase) > T:
                fail, decoded, corrected, flipped = True, bytes(received[:PACKET_BYTES]), 0, 0
            wanted = SYNC_INVERTED if phase == 0 else SYNC
            mismatch = not fail and decoded[0] != wanted
            good_start = not fail and phase == 0 and decoded[0] == SYNC_INVERTED
            doubt = mismatch or (doubt and not good_start)
            flagged = bool(fail or doubt or tag)
            packet = bytearray(decoded)
            packet[0] = SYNC
            if phase == 0:
                generator = -1
            for index in range(1, PACKET_BYTES):
                packet[index] ^= sequence[generator + index]
            generator += PACKET_BYTES
            if flagged:
                packet[1] |= TEI
            source = number - DEINTERLEAVER_PACKETS
            index = index_of(packets[source][0]) if source >= 0 else -1
            emitted.append((index, flagged, bytes(packet)))
            status["packets"] += 1
            if fail:
                status["uncorrectable"] += 1
            else:
                status["bytes"] += corrected
                status["bits"] += flipped
    return emitted, status, first_lock
