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
# Expected receiver output for one segment
# -----------------------------------------------------------------------------
def segment_output(bits, start, confirm, miss, seed):
    # bits: the segment's received bits, which begin at transmitted bit start.
    # Returns the emitted packets as (packet index, flagged, bytes) and the
    # status sums.
    length = len(bits)

    def byte_at(stream_index):
        offset = 8 * stream_index - start
        value = 0
        for bit in bits[offset:offset + 8]:
            value = (value << 1) | int(bit)
        return value

    def slot_visible(slot, width):
        offset = PACKET_BITS * slot - start
        return offset >= 0 and offset + width <= length

    first = -(-start // PACKET_BITS)
    miss_limit = max(miss, 1)

    # Hunting at the sync positions
    run, b8_seen, since = 0, False, 0
    lock = None
    slot = first
    while slot_visible(slot, 8):
        value = byte_at(CODEWORD_BYTES * slot)
        if value in (SYNC, SYNC_INVERTED):
            if value == SYNC_INVERTED and b8_seen and since == 7 and run >= confirm:
                lock = slot
                break
            run = min(run + 1, RUN_MAX)
            if value == SYNC_INVERTED:
                b8_seen, since = True, 0
            elif b8_seen and since != 7:
                since += 1
            else:
                b8_seen = False
        else:
            run, b8_seen, since = 0, False, 0
        slot += 1

    emitted = []
    status = {"packets": 0, "bytes": 0, "bits": 0, "uncorrectable": 0}
    if lock is None:
        return emitted, status, None

    # Tracking: a slot's sync byte is checked, then its bytes flow
    misses = 0
    slot = lock + 1
    end_slot = lock + 1
    while slot_visible(slot, PACKET_BITS):
        value = byte_at(CODEWORD_BYTES * slot)
        if value in (SYNC, SYNC_INVERTED):
            misses = 0
        else:
            misses += 1
            if misses >= miss_limit:
                break
        slot += 1
        end_slot = slot

    sequence = group_sequence(seed)
    for codeword_index in range(lock, end_slot - DEINTERLEAVER_PACKETS):
        received = bytes(
            byte_at(CODEWORD_BYTES * codeword_index + k + CODEWORD_BYTES * (k % BRANCHES))
            for k in range(CODEWORD_BYTES))
        fail, data, count, flipped = rs_decode(received)
        phase = (codeword_index - lock) % GROUP
        packet = bytearray(data)
        packet[0] = SYNC
        for index in range(1, PACKET_BYTES):
            packet[index] ^= prbs_for_byte(sequence, phase, index)
        if fail:
            packet[1] |= TEI
        emitted.append((codeword_index, fail, bytes(packet)))
        status["packets"] += 1
        if fail:
            status["uncorrectable"] += 1
        else:
            status["bytes"] += count
            status["bits"] += flipped
    return emitted, status, lock
