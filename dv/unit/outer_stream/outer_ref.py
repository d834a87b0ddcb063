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
EXCUSE_LIMIT = 24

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


def find_locks(bits, confirm, miss, near=None):
    # Runs the bit-position hunt and the locked check over one segment that
    # starts with a restart. Returns one (lock bit, packet states, lost) per
    # lock: lock bit is the segment offset of the last bit of the locking
    # sync byte, packet states the counter state after each checked sync byte
    # (entry 0 is the locking byte) and lost whether sync was lost. near marks
    # the bits that carry near_erase.
    length = len(bits)
    if near is None:
        near = np.zeros(length, dtype=bool)
    values = np.zeros(length, dtype=np.int32)
    for shift in range(8):
        values[7:] |= bits[7 - shift:length - shift].astype(np.int32) << shift
    sync = (values == SYNC) | (values == SYNC_INVERTED)
    sync[:7] = False
    confirm_limit = max(confirm, 1)
    miss_limit = max(miss, 1)

    episodes = []
    entries = [(0, EMPTY_GROUP)] * PACKET_BITS
    position, first_pass = 0, True
    n = 0
    while n < length:
        fresh = first_pass
        hit = bool(sync[n]) and not (fresh and position < 7)
        old = (0, EMPTY_GROUP) if fresh else entries[position]
        if hit:
            new = (min(old[0] + 1, RUN_MAX), group_step(old[1], values[n] == SYNC_INVERTED))
        else:
            new = (0, EMPTY_GROUP)
        entries[position] = new
        if position == PACKET_BITS - 1:
            position, first_pass = 0, False
        else:
            position += 1
        if not (hit and new[0] >= confirm_limit):
            n += 1
            continue

        # Locked: the sync byte of every following packet is checked
        lock_bit = n
        states = [new[1]]
        misses = 0
        excused = 0
        lost = False
        slot = lock_bit + PACKET_BITS
        while slot < length:
            if sync[slot]:
                misses = 0
                excused = 0
            elif near[slot] and excused < EXCUSE_LIMIT:
                excused += 1
            else:
                misses += 1
            states.append(group_step(states[-1], values[slot] == SYNC_INVERTED))
            if misses >= miss_limit:
                lost = True
                break
            slot += PACKET_BITS
        episodes.append((lock_bit, states, lost))
        if not lost:
            break
        n = slot + 1
        position, first_pass = 0, True
    return episodes


# -----------------------------------------------------------------------------
# Expected receiver output for one segment
# -----------------------------------------------------------------------------
def segment_output(bits, start, confirm, miss, seed, near=None):
    # bits: the segment's received bits, which begin at transmitted bit start.
    # Returns the emitted packets as (transmitted packet index, flagged,
    # bytes), the status sums and the transmitted index of the packet whose
    # sync byte locked, or None. A lock off the packet grid gives index -1.
    length = len(bits)
    if near is None:
        near = np.zeros(length, dtype=bool)
    emitted = []
    status = {"packets": 0, "bytes": 0, "bits": 0, "uncorrectable": 0}
    sequence = group_sequence(seed)
    first_lock = None

    for lock_bit, states, lost in find_locks(bits, confirm, miss, near):
        base = lock_bit - 7
        aligned = (start + base) % PACKET_BITS == 0
        if first_lock is None:
            first_lock = (start + base) // PACKET_BITS if aligned else -1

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
            packet = bytearray(data)
            packet[0] = SYNC
            for index in range(1, PACKET_BYTES):
                packet[index] ^= prbs_for_byte(sequence, phase, index)
            if fail:
                packet[1] |= TEI
            index = (start + base) // PACKET_BITS + codeword if aligned else -1
            emitted.append((index, fail, bytes(packet)))
            status["packets"] += 1
            if fail:
                status["uncorrectable"] += 1
            else:
                status["bytes"] += count
                status["bits"] += flipped
    return emitted, status, first_lock
