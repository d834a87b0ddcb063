# =============================================================================
# common.py : model constants, parameter parsing and PRBS generators
# =============================================================================

from fractions import Fraction

import numpy as np

# -----------------------------------------------------------------------------
# OFDM constants
# -----------------------------------------------------------------------------
NU = {"2k": 2048, "8k": 8192}
K = {"2k": 1705, "8k": 6817}
NMAX = {"2k": 1512, "8k": 6048}
CP_COUNT = {"2k": 45, "8k": 177}
TPS_COUNT = {"2k": 17, "8k": 68}
CP_CLASS_COUNT = {"2k": (12, 11, 11, 11), "8k": (45, 44, 44, 44)}

SYMBOLS_PER_FRAME = 68
PILOT_BOOST = 4.0 / 3.0
BLOCK_CELLS = 126
PACKET_BYTES = 188
CODEWORD_BYTES = 204
PACKETS_PER_GROUP = 8
FORNEY_BRANCHES = 12
FORNEY_DEPTH = 17
SYNC_BYTE = 0x47
SYNC_BYTE_INVERTED = 0xB8

CELL_UNIT = 4096
CSI_UNIT = 64
SOFT_MAX = 15

ADC_RATE = Fraction(256, 7) * 1_000_000
ADC_BITS = 12

BITS_PER_CELL = {"qpsk": 2, "16qam": 4, "64qam": 6}
ASK_NORM = {"qpsk": 2.0, "16qam": 10.0, "64qam": 42.0}

# Puncturing periods, X row over Y row, sent X before Y at each step
PUNCTURE = {
    "1/2": ((1,), (1,)),
    "2/3": ((1, 0), (1, 1)),
    "3/4": ((1, 0, 1), (1, 1, 0)),
    "5/6": ((1, 0, 1, 0, 1), (1, 1, 0, 1, 0)),
    "7/8": ((1, 0, 0, 0, 1, 0, 1), (1, 1, 1, 1, 0, 1, 0)),
}

GUARDS = {"1/32": Fraction(1, 32), "1/16": Fraction(1, 16),
          "1/8": Fraction(1, 8), "1/4": Fraction(1, 4)}
BANDWIDTHS = {8: Fraction(1), 7: Fraction(7, 8), 6: Fraction(6, 8), 5: Fraction(5, 8)}


# -----------------------------------------------------------------------------
# Parameter parsing
# -----------------------------------------------------------------------------
def parse_mode(value):
    text = str(value).strip().lower()
    if text in ("2k", "0", "mode_2k"):
        return "2k"
    if text in ("8k", "1", "mode_8k"):
        return "8k"
    raise ValueError(f"unknown mode {value!r}")


def parse_guard(value):
    if isinstance(value, (int, np.integer)):
        # Register encoding 0..3 or a denominator
        by_code = {0: "1/32", 1: "1/16", 2: "1/8", 3: "1/4"}
        by_denominator = {32: "1/32", 16: "1/16", 8: "1/8", 4: "1/4"}
        if int(value) in by_denominator:
            return by_denominator[int(value)]
        return by_code[int(value)]
    text = str(value).strip().lower().replace("guard_", "").replace("_", "/")
    if text in GUARDS:
        return text
    raise ValueError(f"unknown guard {value!r}")


def parse_constellation(value):
    text = str(value).strip().lower().replace("-", "").replace("const_", "")
    aliases = {"0": "qpsk", "4qam": "qpsk", "1": "16qam", "2": "64qam"}
    text = aliases.get(text, text)
    if text in BITS_PER_CELL:
        return text
    raise ValueError(f"unknown constellation {value!r}")


def parse_rate(value):
    if isinstance(value, (int, np.integer)):
        return ("1/2", "2/3", "3/4", "5/6", "7/8")[int(value)]
    text = str(value).strip().lower().replace("rate_", "").replace("_", "/")
    if text in PUNCTURE:
        return text
    raise ValueError(f"unknown rate {value!r}")


def parse_bandwidth(value):
    text = str(value).strip().lower().replace("mhz", "").replace("bw_", "")
    number = int(float(text))
    if number in BANDWIDTHS:
        return number
    raise ValueError(f"unknown bandwidth {value!r}")


def guard_samples(mode, guard):
    return int(NU[mode] * GUARDS[guard])


def baseband_rate(bandwidth):
    return Fraction(64, 7) * 1_000_000 * BANDWIDTHS[bandwidth]


def adc_over_baseband(bandwidth):
    # 4, 32/7, 16/3, 32/5
    return ADC_RATE / baseband_rate(bandwidth)


# -----------------------------------------------------------------------------
# Pilot PRBS, X^11 + X^2 + 1
# -----------------------------------------------------------------------------
def pilot_prbs(seed, length):
    stages = [(seed >> i) & 1 for i in range(11)]    # stages[0] is stage 1
    bits = np.empty(length, dtype=np.uint8)
    for n in range(length):
        out = stages[10]
        bits[n] = out
        feedback = stages[10] ^ stages[8]
        stages = [feedback] + stages[:10]
    return bits


# -----------------------------------------------------------------------------
# Energy dispersal PRBS, 1 + X^14 + X^15
# -----------------------------------------------------------------------------
class DispersalPrbs:
    def __init__(self, seed):
        self.seed = seed
        self.reset()

    def reset(self):
        self.stages = [(self.seed >> i) & 1 for i in range(15)]

    def step(self):
        out = self.stages[13] ^ self.stages[14]
        self.stages = [out] + self.stages[:14]
        return out

    def byte(self):
        value = 0
        for _ in range(8):
            value = (value << 1) | self.step()
        return value


def dispersal_sequence(seed):
    # Bytes of one group of 8 packets (8 * 188), 0 where the byte is not scrambled
    prbs = DispersalPrbs(seed)
    mask = np.zeros(PACKETS_PER_GROUP * PACKET_BYTES, dtype=np.uint8)
    for packet in range(PACKETS_PER_GROUP):
        for index in range(PACKET_BYTES):
            if index == 0:
                if packet > 0:
                    prbs.byte()
                continue
            mask[packet * PACKET_BYTES + index] = prbs.byte()
    return mask


# -----------------------------------------------------------------------------
# Payload PRBS, X^31 + X^28 + 1
# -----------------------------------------------------------------------------
def payload_bytes(seed, count):
    # Payload bytes are taken MSB first from one PRBS that runs across packets.
    state = (seed & 0x7FFFFFFF) or 1
    bits_needed = count * 8
    out = np.empty(bits_needed, dtype=np.uint8)
    position = 0
    while position < bits_needed:
        bit = ((state >> 30) ^ (state >> 27)) & 1
        state = ((state << 1) | bit) & 0x7FFFFFFF
        out[position] = bit
        position += 1
    return np.packbits(out)


# -----------------------------------------------------------------------------
# Conversions
# -----------------------------------------------------------------------------
def bytes_to_bits(data):
    return np.unpackbits(np.asarray(data, dtype=np.uint8))


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8))
