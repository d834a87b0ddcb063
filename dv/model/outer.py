# =============================================================================
# outer.py : bit-true outer decoder
# =============================================================================

import numpy as np
import reedsolo

from .common import (CODEWORD_BYTES, FORNEY_BRANCHES, FORNEY_DEPTH, PACKET_BYTES,
                     PACKETS_PER_GROUP, SYNC_BYTE, SYNC_BYTE_INVERTED, DispersalPrbs)

RS_CODEC = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)

PACKET_BITS = CODEWORD_BYTES * 8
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
# counter expects counts as a sync byte there, and sync is lost at the
# 4·sync_hold-th miss in a row, whose byte is not passed on. A confirmation of
# another phase is a sync byte whose entry has a run of sync_confirm and a
# confirmed counter, elsewhere or at the kept position with another count.
# The sync_other-th one moves sync to its phase with the Forney contents and
# the output kept. Elsewhere its byte starts a packet and cuts the one in
# progress short, and at the kept position only the counter is replaced.
#
# A byte of the cut packet is passed on when its last bit comes before the
# last bit of the moving sync byte. The model takes this boundary because the
# datasheet leaves it open, and it decides only the length of a codeword that
# is discarded anyway.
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

    def rephase(self, index, before):
        # Unexpected 0xB8 at the kept position, stepped as if not confirmed
        self.count[index] = 0
        self.confirmed[index] = before.phased and (before.count + 1) % PACKETS_PER_GROUP == 0
        self.phased[index] = True


class Segment:
    # One lock: the packets passed on, each with the bit of its sync byte, its
    # length in bytes and the kept counter after its sync byte
    def __init__(self, start, counter):
        self.starts = []
        self.lengths = []
        self.counts = []
        self.confirmed = []
        self.moves = []
        self.lost = False
        self.begin(start, counter)

    @property
    def lock(self):
        return self.starts[0]

    def begin(self, start, counter):
        if self.starts and start - self.starts[-1] < PACKET_BITS:
            self.lengths[-1] = min(-(-(start - self.starts[-1]) // 8), CODEWORD_BYTES)
        self.starts.append(start)
        self.lengths.append(CODEWORD_BYTES)
        self.counts.append(counter.count)
        self.confirmed.append(counter.confirmed)


def lock_segments(values, confirm=SYNC_CONFIRM, other=SYNC_OTHER, hold=SYNC_HOLD):
    # Each lock as a Segment. A move records (packet index, at the kept position).
    segments = []
    need = max(confirm, 1)
    need_other = max(other, 1)
    hold_packets = max(hold, 1) * HOLD_UNIT
    entries = HuntingEntries()
    segment = None
    kept = 0
    # The last row is padded with bytes that are no sync value
    padded = np.concatenate([values, np.full(-values.size % PACKET_BITS, -1, dtype=np.int64)])
    for row_start in range(0, padded.size, PACKET_BITS):
        row = padded[row_start:row_start + PACKET_BITS]
        if segment is not None:
            before = entries.counter(kept)
        sync = entries.step(row)
        gains = sync & (entries.run >= need)
        confirms = gains & entries.confirmed
        kept_done = segment is None
        events = np.flatnonzero(sync)
        if not kept_done:
            events = np.union1d(events, [kept])

        for position in (int(p) for p in events):
            if row_start + position >= values.size:
                break
            start = row_start + position

            # Kept byte
            if segment is not None and position == kept and not kept_done:
                kept_done = True
                value = int(row[kept])
                counter.step(value)
                expected = counter.expected(value)
                if value == SYNC_BYTE_INVERTED and not expected:
                    entries.rephase(kept, before)
                misses = 0 if expected else misses + 1
                if misses >= hold_packets:
                    segment.lost = True
                    segments.append(segment)
                    segment = None
                    continue
                segment.begin(start, counter)
                entry = entries.counter(kept)
                if sync[kept] and entries.run[kept] >= need and entry.confirmed and \
                        entry.count != counter.count:
                    others += 1
                    if others >= need_other:
                        segment.moves.append((len(segment.starts) - 1, True))
                        counter, others, misses = entry, 0, 0
                continue

            # Confirmation elsewhere while held
            if segment is not None:
                if confirms[position]:
                    others += 1
                    if others >= need_other:
                        counter = entries.counter(position)
                        segment.begin(start, counter)
                        segment.moves.append((len(segment.starts) - 1, False))
                        kept, kept_done, others, misses = position, True, 0, 0
                continue

            # Gain
            if gains[position]:
                kept = position
                counter = entries.counter(kept)
                segment = Segment(start, counter)
                kept_done, others, misses = True, 0, 0

        if segment is not None and not kept_done:
            break
    if segment is not None:
        segments.append(segment)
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


def forney_deinterleave_packets(packets):
    # Packets of any length, each starting on branch 0. Every branch is a delay
    # line counted in its own bytes, so a short packet gives fewer bytes to its
    # later branches. Returns the output bytes and whether each left the fill.
    lengths = [len(packet) for packet in packets]
    stream = np.concatenate(packets) if packets else np.zeros(0, dtype=np.uint8)
    branch = np.concatenate([np.arange(length) % FORNEY_BRANCHES for length in lengths]) \
        if packets else np.zeros(0, dtype=np.int64)
    out = np.zeros_like(stream)
    filled = np.zeros(stream.size, dtype=bool)
    for index in range(FORNEY_BRANCHES):
        delay = (FORNEY_BRANCHES - 1 - index) * FORNEY_DEPTH
        positions = np.flatnonzero(branch == index)
        if positions.size > delay:
            out[positions[delay:]] = stream[positions[:positions.size - delay]]
            filled[positions[delay:]] = True
    return out, filled


def dispersal_run(seed, packets):
    # Bytes of the first packets after a reload, 0 on every sync byte
    prbs = DispersalPrbs(seed)
    mask = np.zeros(packets * PACKET_BYTES, dtype=np.uint8)
    for packet in range(packets):
        if packet > 0:
            prbs.byte()
        for index in range(1, PACKET_BYTES):
            mask[packet * PACKET_BYTES + index] = prbs.byte()
    return mask


def descramble(packet, phase, mask):
    out = np.asarray(packet, dtype=np.uint8) ^ mask[phase * PACKET_BYTES:(phase + 1) * PACKET_BYTES]
    out[0] = SYNC_BYTE
    return out


# -----------------------------------------------------------------------------
# Whole decoder
# -----------------------------------------------------------------------------
def segment_codewords(bits, segment):
    # Codewords that leave the syndrome stage, as (packet index, bytes, group
    # start). Codeword output begins at the first group start of whole bytes
    # after the fill with the counter confirmed, and a codeword shortened by a
    # move is discarded.
    bits = np.asarray(bits, dtype=np.uint8)
    packets = []
    for start, length in zip(segment.starts, segment.lengths):
        chunk = bits[start:start + length * 8]
        packets.append(np.packbits(chunk[:chunk.size - chunk.size % 8]))
    out, filled = forney_deinterleave_packets(packets)
    codewords = []
    offset = 0
    delivering = False
    for index, packet in enumerate(packets):
        word = out[offset:offset + packet.size]
        whole = packet.size == CODEWORD_BYTES and bool(filled[offset:offset + packet.size].all())
        offset += packet.size
        group_start = (segment.counts[index] - (FORNEY_BRANCHES - 1)) % PACKETS_PER_GROUP == 0
        if not delivering:
            delivering = whole and group_start and segment.confirmed[index]
        if delivering and packet.size == CODEWORD_BYTES:
            codewords.append((index, word, group_start))
    return codewords


def decode_stream(bits, dispersal_seed, sync_confirm=SYNC_CONFIRM, sync_other=SYNC_OTHER,
                  sync_hold=SYNC_HOLD):
    # Returns a list of dicts: data (188 bytes), error flag, corrected bytes
    values = bytes_at_every_bit(bits)
    packets = []
    for segment in lock_segments(values, sync_confirm, sync_other, sync_hold):
        codewords = segment_codewords(bits, segment)

        # The generator runs on from its last reload, also across a move
        phases = []
        phase = 0
        for _, _, group_start in codewords:
            phase = 0 if group_start else phase + 1
            phases.append(phase)
        if not codewords:
            continue
        mask = dispersal_run(dispersal_seed, max(phases) + 1)

        for (_, word, _), phase in zip(codewords, phases):
            data, corrected = rs_decode(word)
            bits_fixed = 0
            if corrected > 0:
                encoded = np.frombuffer(bytes(RS_CODEC.encode(bytes(data))), dtype=np.uint8)
                bits_fixed = int(np.unpackbits(encoded ^ word).sum())
            packet = descramble(data, phase, mask)
            error = corrected < 0
            if error:
                packet[1] |= TRANSPORT_ERROR
            packets.append({"data": packet, "error": error, "corrected": max(corrected, 0),
                            "corrected_bits": bits_fixed})
    return packets
