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
# The rules follow OUTER_CFG: lock after sync_confirm sync bytes one packet
# apart, loss after sync_miss missed ones, a packet counter phased by the first
# 0xB8 and confirmed by the next one a group later, and output from the first
# group start after the Forney deinterleaver has filled.
def bytes_at_every_bit(bits):
    bits = np.asarray(bits, dtype=np.int64)
    count = bits.size - 7
    values = np.zeros(max(count, 0), dtype=np.int64)
    for position in range(8):
        values = (values << 1) | bits[position:position + count]
    return values


def is_sync(value):
    return (value == SYNC_BYTE) | (value == SYNC_BYTE_INVERTED)


class PacketCounter:
    def __init__(self):
        self.count = 0
        self.phased = False
        self.confirmed = False

    def step(self, value):
        if self.phased:
            self.count = (self.count + 1) % PACKETS_PER_GROUP
        if value == SYNC_BYTE_INVERTED and not self.confirmed:
            self.confirmed = self.phased and self.count == 0
            self.phased = True
            self.count = 0


def find_lock(values, start, confirm):
    # First byte start position, at or after start, that ends a run of
    # max(confirm, 1) sync bytes one packet apart, all inside this pass
    need = max(confirm, 1)
    rows = (values.size - start) // PACKET_BITS
    run = np.zeros(PACKET_BITS, dtype=np.int64)
    for row in range(rows):
        base = start + row * PACKET_BITS
        run = np.where(is_sync(values[base:base + PACKET_BITS]), np.minimum(run + 1, 15), 0)
        hits = np.flatnonzero(run == need)
        if hits.size:
            return base + int(hits[0])
    return None


def lock_segments(values, confirm=3, miss=4):
    # Each lock as (lock position, packets held, first output codeword or None)
    segments = []
    start = 0
    need_miss = max(miss, 1)
    while True:
        lock = find_lock(values, start, confirm)
        if lock is None:
            return segments
        counter = PacketCounter()
        for run in range(max(confirm, 1) - 1, -1, -1):
            counter.step(values[lock - run * PACKET_BITS])

        misses = 0
        first = None
        packet = 1
        lost = False
        while lock + packet * PACKET_BITS < values.size:
            value = values[lock + packet * PACKET_BITS]
            counter.step(value)
            if is_sync(value):
                misses = 0
            else:
                misses += 1
                if misses >= need_miss:
                    lost = True
                    break
            if first is None and packet >= FORNEY_BRANCHES - 1 and counter.confirmed and \
                    (counter.count - (FORNEY_BRANCHES - 1)) % PACKETS_PER_GROUP == 0:
                first = packet - (FORNEY_BRANCHES - 1)
            packet += 1

        # Codeword n leaves at the sync byte of packet n + 11, the packet of a
        # loss included in the count but not passed on
        segments.append((lock, packet, first))
        if not lost:
            return segments
        start = lock + packet * PACKET_BITS + 8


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
def decode_stream(bits, dispersal_seed, sync_confirm=3, sync_miss=4):
    # Returns a list of dicts: data (188 bytes), error flag, corrected bytes
    values = bytes_at_every_bit(bits)
    mask = dispersal_sequence(dispersal_seed)
    packets = []
    for lock, held, first in lock_segments(values, sync_confirm, sync_miss):
        if first is None:
            continue
        stream = np.packbits(np.asarray(bits[lock:lock + held * PACKET_BITS], dtype=np.uint8))
        deinterleaved = forney_deinterleave(stream)
        for codeword in range(first, held - (FORNEY_BRANCHES - 1)):
            start = FILL_BYTES + codeword * CODEWORD_BYTES
            word = deinterleaved[start:start + CODEWORD_BYTES]
            if word.size < CODEWORD_BYTES:
                break
            data, corrected = rs_decode(word)
            bits_fixed = 0
            if corrected > 0:
                encoded = np.frombuffer(bytes(RS_CODEC.encode(bytes(data))), dtype=np.uint8)
                bits_fixed = int(np.unpackbits(encoded ^ word).sum())
            packet = descramble(data, (codeword - first) % PACKETS_PER_GROUP, mask)
            error = corrected < 0
            if error:
                packet[1] |= TRANSPORT_ERROR
            packets.append({"data": packet, "error": error, "corrected": max(corrected, 0),
                            "corrected_bits": bits_fixed})
    return packets
