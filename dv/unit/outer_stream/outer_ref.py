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


def find_locks(bits, confirm, other, hold):
    # Runs the bit-position search and the held sync over one segment that
    # starts with a restart. Returns one (lock bit, packet states, lost) per
    # lock: lock bit is the segment offset of the last bit of the locking
    # sync byte, packet states the counter state after each checked sync byte
    # (entry 0 is the locking byte) and lost whether sync was lost, in which
    # case the last checked sync byte is not passed on. The search runs on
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
    states = []
    doubts = []
    lock_bit = 0
    misses = 0
    others = 0
    for n in range(length):
        position = n % PACKET_BITS
        held_before = held
        at_kept = held and n == kept_slot

        # Kept position: only the byte the counter expects is a sync byte
        misplaced = False
        if at_kept:
            state = states[-1]
            if state[1]:
                wanted = SYNC_INVERTED if state[2] == GROUP - 1 else SYNC
                expected = values[n] == wanted
                misplaced = values[n] == SYNC_INVERTED and not expected
            else:
                expected = bool(sync[n])
            states.append(group_step(state, values[n] == SYNC_INVERTED))
            # Doubtful group phase (datasheet 3.6): both a 0xB8 that the
            # confirmed counter does not expect and a 0x47 at a group start,
            # with no expected 0xB8 of a group start since either
            if state[1] and wanted == SYNC_INVERTED:
                if expected:
                    seen_misplaced = seen_wrong_start = False
                elif values[n] == SYNC:
                    seen_wrong_start = True
            seen_misplaced = seen_misplaced or misplaced
            doubts.append(seen_misplaced and seen_wrong_start)
            misses = 0 if expected else misses + 1
            if misses >= hold_limit or others >= other_limit:
                episodes.append((lock_bit, states, True, doubts))
                held = False
            else:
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
            states = [new[1]]
            doubts = [False]
            seen_misplaced = seen_wrong_start = False
            misses = 0
            others = 0
        elif run_reached and held_before and new[1][1] and (
                not at_kept or new[1][2] != states[-1][2]):
            others = min(others + 1, OTHER_MAX)
    if held:
        episodes.append((lock_bit, states, False, doubts))
    return episodes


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
    sequence = group_sequence(seed)
    first_lock = None

    def transmitted(offset):
        if removed is not None and offset >= removed[0]:
            return start + offset + removed[1]
        return start + offset

    for lock_bit, states, lost, doubts in find_locks(bits, confirm, other, hold):
        base = lock_bit - 7
        aligned = transmitted(base) % PACKET_BITS == 0
        if first_lock is None:
            first_lock = transmitted(base) // PACKET_BITS if aligned else -1

        def byte_at(index, base=base):
            offset = base + 8 * index
            value = 0
            for bit in bits[offset:offset + 8]:
                value = (value << 1) | int(bit)
            return value

        # Packets passed on: a lost packet's sync byte is not passed
        passed = len(states) - 1 if lost else len(states)
        whole = 0
        while whole < passed and base + PACKET_BITS * (whole + 1) <= length:
            whole += 1

        # Output from the first group start, all of whose bytes arrived after
        # lock, once the counter is confirmed
        first_out = None
        for packet in range(DEINTERLEAVER_PACKETS, passed):
            _, confirmed, count = states[packet]
            if confirmed and (count - DEINTERLEAVER_PACKETS) % GROUP == 0:
                first_out = packet - DEINTERLEAVER_PACKETS
                break
        if first_out is None:
            continue

        # Codewords of doubtful group phase (datasheet 3.6) leave flagged
        doubt = False
        for codeword in range(first_out, whole - DEINTERLEAVER_PACKETS):
            received = bytes(
                byte_at(CODEWORD_BYTES * codeword + k + CODEWORD_BYTES * (k % BRANCHES))
                for k in range(CODEWORD_BYTES))
            fail, data, count, flipped = rs_decode(received)
            # A codeword with more than T bytes from flagged bits is failed
            erased = sum(
                1 for k in range(CODEWORD_BYTES)
                if near[base + 8 * (CODEWORD_BYTES * codeword + k + CODEWORD_BYTES * (k % BRANCHES)) + 7])
            if erased > T:
                fail, data, count, flipped = True, bytes(received[:PACKET_BYTES]), 0, 0
            phase = (codeword - first_out) % GROUP
            wanted = SYNC_INVERTED if phase == 0 else SYNC
            mismatch = not fail and data[0] != wanted
            good_start = not fail and phase == 0 and data[0] == SYNC_INVERTED
            doubt = mismatch or (doubt and not good_start)
            flagged = bool(fail or doubt or doubts[codeword + DEINTERLEAVER_PACKETS])
            packet = bytearray(data)
            packet[0] = SYNC
            for index in range(1, PACKET_BYTES):
                packet[index] ^= prbs_for_byte(sequence, phase, index)
            if flagged:
                packet[1] |= TEI
            index = transmitted(base) // PACKET_BITS + codeword if aligned else -1
            emitted.append((index, flagged, bytes(packet)))
            status["packets"] += 1
            if fail:
                status["uncorrectable"] += 1
            else:
                status["bytes"] += count
                status["bits"] += flipped
    return emitted, status, first_lock
