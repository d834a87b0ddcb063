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
# The rules follow the outer decoder datasheet, section 3. The hunting entry of
# each of the 1632 bit positions holds a run of consecutive sync bytes and a
# packet counter, and it is stepped on every bit whether sync is held or not.
# Sync is gained on the sync byte whose entry reaches a run of sync_confirm.
# While it is held, the kept phase flywheels: only the byte that the kept
# counter expects counts as a sync byte there, and sync is lost on 4·sync_hold
# misses in a row, or at the next kept byte after sync_other confirmations of
# another phase (a sync byte elsewhere whose entry has a run of sync_confirm
# and a confirmed counter). The lost byte is not passed on, and a sync byte
# whose entry already holds the run gains sync again at once. Output begins at
# the first group start after the Forney fill once the kept counter is
# confirmed.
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
    def __init__(self, count=0, phased=False, confirmed=False):
        self.count = count
        self.phased = phased
        self.confirmed = confirmed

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


class HuntingEntries:
    # Run and packet counter of every bit position, stepped one packet row of
    # 1632 positions at a time
    def __init__(self):
        self.run = np.zeros(PACKET_BITS, dtype=np.int64)
        self.count = np.zeros(PACKET_BITS, dtype=np.int64)
        self.phased = np.zeros(PACKET_BITS, dtype=bool)
        self.confirmed = np.zeros(PACKET_BITS, dtype=bool)

    def step(self, row):
        sync = is_sync(row)
        inverted = row == SYNC_BYTE_INVERTED
        count = np.where(self.phased, (self.count + 1) % PACKETS_PER_GROUP, self.count)
        rephase = inverted & ~self.confirmed
        confirmed = np.where(rephase, self.phased & (count == 0), self.confirmed)
        phased = self.phased | rephase
        count = np.where(rephase, 0, count)
        self.run = np.where(sync, np.minimum(self.run + 1, 15), 0)
        self.count = np.where(sync, count, 0)
        self.phased = sync & phased
        self.confirmed = sync & confirmed
        return sync

    def counter(self, index):
        return PacketCounter(int(self.count[index]), bool(self.phased[index]),
                             bool(self.confirmed[index]))


def lock_segments(values, confirm=SYNC_CONFIRM, other=SYNC_OTHER, hold=SYNC_HOLD):
    # Each lock as (lock position, packets held, first output codeword or None).
    # The packets held count the packet of a loss, which is not passed on.
    segments = []
    need = max(confirm, 1)
    need_other = max(other, 1)
    hold_packets = max(hold, 1) * HOLD_UNIT
    entries = HuntingEntries()
    held = False
    indices = np.arange(PACKET_BITS)
    # The last row is padded with bytes that are no sync value
    padded = np.concatenate([values, np.full(-values.size % PACKET_BITS, -1, dtype=np.int64)])
    for row_start in range(0, padded.size, PACKET_BITS):
        row = padded[row_start:row_start + PACKET_BITS]
        sync = entries.step(row)
        gains = sync & (entries.run >= need)
        confirms = gains & entries.confirmed
        search_from = 0
        if held and row_start + kept >= values.size:
            break

        if held:
            value = row[kept]
            others += int(np.count_nonzero(confirms[:kept]))
            lost = others >= need_other
            if not lost:
                counter.step(value)
                misses = 0 if counter.expected(value) else misses + 1
                lost = misses >= hold_packets
            if lost:
                segments.append((lock, packet, first))
                held = False
                search_from = kept + 1
            else:
                if first is None and packet >= FORNEY_BRANCHES - 1 and counter.confirmed and \
                        (counter.count - (FORNEY_BRANCHES - 1)) % PACKETS_PER_GROUP == 0:
                    first = packet - (FORNEY_BRANCHES - 1)
                others += int(np.count_nonzero(confirms[kept + 1:]))
                packet += 1

        if not held:
            hits = np.flatnonzero(gains & (indices >= search_from) &
                                  (row_start + indices < values.size))
            if hits.size:
                kept = int(hits[0])
                lock = row_start + kept
                counter = entries.counter(kept)
                held = True
                others = int(np.count_nonzero(confirms[kept + 1:]))
                misses = 0
                first = None
                packet = 1
    if held:
        segments.append((lock, packet, first))
    return segments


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
