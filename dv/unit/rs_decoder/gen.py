#!/usr/bin/env python3
# =============================================================================
# gen.py : RS(204,188) codewords with byte errors and the expected decoding
# =============================================================================

import pathlib
import sys

import numpy as np
import reedsolo

CODEWORD_BYTES = 204
PACKET_BYTES = 188
PARITY_BYTES = 16
T = 8
SEED = 20261220

# DVB field: x^8 + x^4 + x^3 + x^2 + 1, generator roots alpha^0 .. alpha^15
CODEC = reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)


def reference_decode(received):
    # Returns (fail, data, corrected bytes, corrected bits)
    try:
        message = bytes(CODEC.decode(bytearray(received))[0])
    except reedsolo.ReedSolomonError:
        return True, received[:PACKET_BYTES], 0, 0
    encoded = bytes(CODEC.encode(message))
    diff = [a ^ b for a, b in zip(encoded, received)]
    distance = sum(1 for d in diff if d)
    if distance > T:
        return True, received[:PACKET_BYTES], 0, 0
    bits = sum(bin(d).count("1") for d in diff)
    return False, message, distance, bits


def corrupt(rng, codeword, count, positions=None):
    word = bytearray(codeword)
    if positions is None:
        positions = rng.choice(CODEWORD_BYTES, size=count, replace=False)
    for position in positions:
        word[position] ^= int(rng.integers(1, 256))
    return bytes(word)


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    cases = []
    for errors in range(0, T + 1):
        cases += [(errors, None)] * 24
    for errors in range(T + 1, 2 * PARITY_BYTES + 1):
        cases += [(errors, None)] * 6

    # Placement corners: sync byte, parity only, both ends, a burst
    cases += [(1, [0]), (8, list(range(PACKET_BYTES, PACKET_BYTES + 8))),
              (2, [0, CODEWORD_BYTES - 1]), (8, list(range(90, 98))),
              (9, list(range(90, 99))), (16, list(range(PACKET_BYTES, CODEWORD_BYTES)))]

    inputs, expected, flags = [], [], []
    summary = {"corrected": 0, "failed": 0, "bytes": 0}
    for errors, positions in cases:
        payload = bytes(rng.integers(0, 256, size=PACKET_BYTES, dtype=np.uint8))
        codeword = bytes(CODEC.encode(payload))
        assert len(codeword) == CODEWORD_BYTES
        received = corrupt(rng, codeword, errors, positions)
        fail, data, count, bits = reference_decode(received)
        if not fail:
            assert data == payload, "reference decoder returned another codeword"
        inputs.extend(received)
        expected.extend(data)
        flags.append((int(fail) << 11) | (count << 7) | bits)
        summary["failed" if fail else "corrected"] += 1
        summary["bytes"] += count

    (outdir / "rs_in.hex").write_text("".join(f"{b:02x}\n" for b in inputs))
    (outdir / "rs_expected.hex").write_text("".join(f"{b:02x}\n" for b in expected))
    (outdir / "rs_flags.hex").write_text("".join(f"{f:03x}\n" for f in flags))
    (outdir / "rs_count.txt").write_text(f"{len(cases)}\n")
    print(f"codewords {len(cases)} decodable {summary['corrected']} "
          f"uncorrectable {summary['failed']} corrected bytes {summary['bytes']}")


if __name__ == "__main__":
    main()
