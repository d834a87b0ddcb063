# =============================================================================
# outer.py : bit-true outer decoder
# =============================================================================

import numpy as np
import reedsolo

from .common import (CODEWORD_BYTES, FORNEY_BRANCHES, FORNEY_DEPTH, PACKET_BYTES,
                     PACKETS_PER_GROUP, SYNC_BYTE, SYNC_BYTE_INVERTED,
                     dispersal_sequence)

RS_CODEC = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)

PACKET_BITS = CODEWORD_BYTES * 8
LOCK_CONFIRMS = 4
LOSS_MISSES = 8
FILL_BYTES = (FORNEY_BRANCHES - 1) * FORNEY_DEPTH * FORNEY_BRANCHES
TRANSPORT_ERROR = 0x80


# -----------------------------------------------------------------------------
# Reed-Solomon
# -----------------------------------------------------------------------------
def rs_decode(codeword):
    # Returns the 188 data bytes and the number of corrected bytes, or -1 when
    # the codeword is uncorrectable (data bytes then pass through unchanged).
    received = np.asarray(codeword, dtype=np.uint8)
    try:
        message = RS_CODEC.decode(bytearray(received.tobytes()))[0]
    except reedsolo.ReedSolomonError:
        return received[:PACKET_BYTES].copy(), -1

    # Past t errors the decoder can return a wrong word, so measure the distance.
    data = np.frombuffer(bytes(message), dtype=np.uint8).copy()
    encoded = np.frombuffer(bytes(RS_CODEC.encode(bytes(data))), dtype=np.uint8)
    distance = int(np.count_nonzero(encoded != received))
    if distance > 8:
        return received[:PACKET_BYTES].copy(), -1
    return data, distance


# -----------------------------------------------------------------------------
# Sync search
# -----------------------------------------------------------------------------
def bytes_at_every_bit(bits):
    bits = np.asarray(bits, dtype=np.int64)
    count = bits.size - 7
    values = np.zeros(max(count, 0), dtype=np.int64)
    for position in range(8):
        values = (values << 1) | bits[position:position + count]
    return values


def is_sync(value):
    return (value == SYNC_BYTE) | (value == SYNC_BYTE_INVERTED)


def find_sync(values, start=0):
    # First bit position from start whose byte and the next LOCK_CONFIRMS - 1
    # bytes one packet apart are all sync bytes
    span = (LOCK_CONFIRMS - 1) * PACKET_BITS
    last = values.size - span
    if last <= start:
        return None
    candidates = np.flatnonzero(is_sync(values[start:last])) + start
    for position in candidates:
        ahead = values[position:position + span + 1:PACKET_BITS]
        if np.all(is_sync(ahead)):
            return int(position)
    return None


# -----------------------------------------------------------------------------
# Forney deinterleaver and descrambler
# -----------------------------------------------------------------------------
def forney_deinterleave(stream):
    # Branch j delays by (11 - j) * M, so the output lags the input by 2244 bytes.
    stream = np.asarray(stream, dtype=np.uint8)
    out = np.zeros_like(stream)
    for branch in range(FORNEY_BRANCHES):
        delay = (FORNEY_BRANCHES - 1 - branch) * FORNEY_DEPTH * FORNEY_BRANCHES
        positions = np.arange(branch, stream.size, FORNEY_BRANCHES)
        targets = positions + delay
        keep = targets < stream.size
        out[targets[keep]] = stream[positions[keep]]
    return out


def descramble(packet, phase, mask):
    out = np.asarray(packet, dtype=np.uint8) ^ mask[phase * PACKET_BYTES:(phase + 1) * PACKET_BYTES]
    out[0] = SYNC_BYTE
    return out


# -----------------------------------------------------------------------------
# Whole decoder
# -----------------------------------------------------------------------------
def decode_stream(bits, dispersal_seed):
    # Returns a list of dicts: data (188 bytes), error flag, corrected bytes
    values = bytes_at_every_bit(bits)
    mask = dispersal_sequence(dispersal_seed)
    packets = []
    search_from = 0

    while True:
        lock = find_sync(values, search_from)
        if lock is None:
            break

        # Sync positions flywheel until LOSS_MISSES misses in a row
        positions = []
        misses = 0
        position = lock
        while position + PACKET_BITS <= values.size:
            if is_sync(values[position]):
                misses = 0
            else:
                misses += 1
                if misses >= LOSS_MISSES:
                    break
            positions.append(position)
            position += PACKET_BITS
        search_from = position + 1

        # Group phase from an inverted sync byte confirmed a group later
        phase_origin = None
        for index in range(len(positions) - PACKETS_PER_GROUP):
            if values[positions[index]] == SYNC_BYTE_INVERTED and \
                    values[positions[index + PACKETS_PER_GROUP]] == SYNC_BYTE_INVERTED:
                phase_origin = index
                break
        if phase_origin is None:
            continue

        # Aligned byte stream from the lock point
        whole = len(positions) * CODEWORD_BYTES
        stream = np.packbits(np.asarray(bits[lock:lock + whole * 8], dtype=np.uint8))
        deinterleaved = forney_deinterleave(stream)

        # Codeword c leaves the deinterleaver at FILL_BYTES + 204 c
        first = phase_origin % PACKETS_PER_GROUP
        codeword = first
        while FILL_BYTES + (codeword + 1) * CODEWORD_BYTES <= deinterleaved.size:
            start = FILL_BYTES + codeword * CODEWORD_BYTES
            word = deinterleaved[start:start + CODEWORD_BYTES]
            data, corrected = rs_decode(word)
            phase = (codeword - phase_origin) % PACKETS_PER_GROUP
            packet = descramble(data, phase, mask)
            error = corrected < 0
            if error:
                packet[1] |= TRANSPORT_ERROR
            packets.append({"data": packet, "error": error, "corrected": max(corrected, 0)})
            codeword += 1
    return packets
