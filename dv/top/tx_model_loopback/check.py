#!/usr/bin/env python3
# =============================================================================
# check.py : reference receiver on the testbench captures
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))

import numpy as np  # noqa: E402

from capture_check import read_packets  # noqa: E402
from model import rx, tx  # noqa: E402

# Capture name, least packets, least MER (dB) or None
CAPTURES = (
    ("adc", 24, 50.0),
    ("adc_echo", 60, None),
    ("adc_5mhz", 50, 50.0),
    ("adc_8k", 150, 45.0),
)


def check_capture(outdir, name, minimum, mer_floor):
    failures = []
    prefix = os.path.join(outdir, name)
    sent = read_packets(prefix + "_packets.hex")
    samples, sidecar = rx.read_capture(prefix + ".bin")
    config = rx.config_from_sidecar(sidecar)

    # The testbench's packets against the model's payload convention
    model_packets = tx.make_packets(len(sent), config.payload_seed)
    if not all(np.array_equal(a, b) for a, b in zip(sent, model_packets)):
        failures.append("transmitted packets differ from the model's payload convention")

    result = rx.Receiver(config).run(samples, sidecar.get("lead_samples", 0) or 0,
                                     sidecar.get("first_symbol", 0) or 0)
    packets = result["packets"]
    sequences = [int.from_bytes(bytes(p["data"][1:5]), "big") for p in packets]
    flagged = sum(1 for p in packets if p["error"])
    wrong = sum(1 for p, s in zip(packets, sequences)
                if not p["error"] and (s >= len(sent) or not np.array_equal(p["data"], sent[s])))
    print(f"METRIC {name} packets {len(packets)} flagged {flagged} wrong {wrong} "
          f"mer {result['mer_db']:.2f} dB")

    if len(packets) < minimum:
        failures.append(f"{len(packets)} packets decoded, expected at least {minimum}")
    if flagged or wrong:
        failures.append(f"{flagged} flagged and {wrong} wrong packets")
    if sequences and sequences != list(range(sequences[0], sequences[0] + len(sequences))):
        failures.append("packets out of order or missing")
    if mer_floor is not None and not result["mer_db"] >= mer_floor:
        failures.append(f"MER {result['mer_db']:.2f} dB below {mer_floor} dB")
    return [f"{name}: {text}" for text in failures]


def main():
    if len(sys.argv) != 2:
        print("usage: check.py OUTDIR")
        return 2
    outdir = sys.argv[1]
    failures = []
    for name, minimum, mer_floor in CAPTURES:
        try:
            failures += check_capture(outdir, name, minimum, mer_floor)
        except Exception as error:  # a capture that cannot be decoded fails
            failures.append(f"{name}: {type(error).__name__}: {error}")
    for text in failures:
        print(f"FAIL {text}")
    print("all captures decoded" if not failures else f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
