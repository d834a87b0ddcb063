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
# Lock comes after sync_confirm sync bytes one packet apart at one bit
# position. The kept phase then flywheels: a missed sync byte keeps the phase,
# the packet counter and the Forney contents, and every packet leaves. Once the
# packet counter is confirmed, only the byte that it expects (0xB8 at a group
# start, 0x47 elsewhere) counts as a sync byte at the kept phase. The hunt runs
# on at every other bit position, and sync is lost on the sync byte that
# confirms one of them for the sync_other-th time (a run of
# sync_confirm + sync_other - 1 sync bytes), or on the packet that brings the
# count of packets with no sync byte to 4·sync_hold. The packet counter is
# phased by the first 0xB8 and confirmed by the next one a group later, and
# output begins at the first group start after the Forney deinterleaver has
# filled.
SYNC_CONFIRM = 3
SYNC_OTHER = 3
SYNC_HOLD = 0x80
HOLD_UNIT = 4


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

    def expected(self, value):
        # Sync byte at the kept phase, after the counter has stepped on it
        if not self.confirmed:
            return bool(is_sync(value))
        return value == (SYNC_BYTE_INVERTED if self.count == 0 else SYNC_BYTE)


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


def lock_segments(values, confirm=SYNC_CONFIRM, other=SYNC_OTHER, hold=SYNC_HOLD):
    # Each lock as (lock position, packets held, first output codeword or None).
    # The packets held count the packet of a loss, which is not passed on.
    segments = []
    start = 0
    need = max(confirm, 1)
    other_run = need + max(other, 1) - 1
    hold_packets = max(hold, 1) * HOLD_UNIT
    while True:
        lock = find_lock(values, start, confirm)
        if lock is None:
            return segments
        counter = PacketCounter()
        for run in range(need - 1, -1, -1):
            counter.step(values[lock - run * PACKET_BITS])

        # Hunt at the other positions, with the runs that led to the lock
        run = np.zeros(PACKET_BITS, dtype=np.int64)
        for back in range(need - 1, -1, -1):
            base = lock - back * PACKET_BITS - PACKET_BITS + 1
            row = values[max(base, 0):base + PACKET_BITS]
            if row.size == PACKET_BITS:
                run = np.where(is_sync(row), np.minimum(run + 1, 15), 0)
        run[-1] = 0

        since_sync = 0
        first = None
        packet = 1
        loss = None
        while lock + packet * PACKET_BITS < values.size:
            base = lock + (packet - 1) * PACKET_BITS + 1
            row = values[base:base + PACKET_BITS]
            run = np.where(is_sync(row), np.minimum(run + 1, 15), 0)
            run[-1] = 0
            hits = np.flatnonzero(run[:-1] >= other_run)
            if hits.size:
                loss = base + int(hits[0])
                break

            value = values[lock + packet * PACKET_BITS]
            counter.step(value)
            if counter.expected(value):
                since_sync = 0
            else:
                since_sync += 1
                if since_sync >= hold_packets:
                    loss = lock + packet * PACKET_BITS
                    break
            if first is None and packet >= FORNEY_BRANCHES - 1 and counter.confirmed and \
                    (counter.count - (FORNEY_BRANCHES - 1)) % PACKETS_PER_GROUP == 0:
                first = packet - (FORNEY_BRANCHES - 1)
            packet += 1

        # Codeword n leaves at the sync byte of packet n + 11. A loss inside
        # packet k stops the output before that packet's sync byte.
        segments.append((lock, packet, first))
        if loss is None:
            return segments
        start = loss + 8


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
def decode_stream(bits, dispersal_seed, sync_confirm=SYNC_CONFIRM, sync_other=SYNC_OTHER,
                  sync_hold=SYNC_HOLD):
    # Returns a list of dicts: data (188 bytes), error flag, corrected bytes
    values = bytes_at_every_bit(bits)
    mask = dispersal_sequence(dispersal_seed)
    packets = []
    for lock, held, first in lock_segments(values, sync_confirm, sync_other, sync_hold):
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
