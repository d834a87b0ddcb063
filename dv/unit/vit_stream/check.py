#!/usr/bin/env python3
# =============================================================================
# check.py : Viterbi BER and re-encoder count against the references
# =============================================================================

import json
import os
import sys

import numpy as np

# Decoded errors may exceed the whole-run decoder's by this margin, because the
# hardware decides from a sliding traceback rather than from the whole run.
BER_RATIO = 1.25
BER_SLACK = 8
WINDOW_RATIO = 0.1
WINDOW_SLACK = 5
ERASE_MARGIN = 64


def encode(bits):
    register = 0
    x = np.zeros(len(bits), dtype=np.int64)
    y = np.zeros(len(bits), dtype=np.int64)
    for index, bit in enumerate(bits):
        register = ((register >> 1) | (int(bit) << 6)) & 0x7F
        x[index] = bin(register & 0o171).count("1") & 1
        y[index] = bin(register & 0o133).count("1") & 1
    return x, y


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "reference.json")) as handle:
        reference = json.load(handle)
    segments = reference["segments"]
    window = 1 << reference["window_log2"]
    output = np.loadtxt(os.path.join(outdir, "bits_out.txt"), dtype=np.int64, ndmin=2)
    ber = np.loadtxt(os.path.join(outdir, "ber_out.txt"), dtype=np.int64, ndmin=2)

    starts = list(np.flatnonzero(output[:, 0] == 1)) + [output.shape[0]]
    runs = [output[starts[i]:starts[i + 1], 1] for i in range(len(starts) - 1)]
    failed = False
    if len(runs) != len(segments):
        print(f"FAIL: {len(runs)} runs in the output, {len(segments)} sent")
        return 1

    # A flush clears the window counters, so windows restart at its segment
    compared_reencoded = []
    compared_channel = []
    windows_reencoded = []
    windows_channel = []

    def close_windows():
        count = len(compared_reencoded) // window
        windows_reencoded.extend(np.array(compared_reencoded[:count * window]).reshape(-1, window).sum(axis=1))
        windows_channel.extend(np.array(compared_channel[:count * window]).reshape(-1, window).sum(axis=1))
        compared_reencoded.clear()
        compared_channel.clear()

    for number, (run, segment) in enumerate(zip(runs, segments)):
        if segment.get("after_flush"):
            close_windows()
        source = np.array(segment["bits"][:run.size])
        own = np.array(segment["own_bits"][:run.size])
        team = np.array(segment["team_bits"][:run.size])
        # Bits flagged near_erase may be wrong and are left out
        counted = np.ones(run.size, dtype=bool)
        if segment.get("erased"):
            first, last = segment["erased"]
            counted[max(first - ERASE_MARGIN, 0):last + ERASE_MARGIN + 1] = False
        hardware_errors = int(np.sum((run != source) & counted))
        own_errors = int(np.sum((own != source) & counted))
        label = f"{number}_{segment['rate'].replace('/', '_')}_{'noisy' if segment['noisy'] else 'clean'}"
        print(f"METRIC bits_{label} {run.size}")
        print(f"METRIC errors_{label} {hardware_errors}")
        print(f"METRIC own_model_errors_{label} {own_errors}")
        team_errors = int(np.sum((team != source) & counted))
        print(f"METRIC team_model_errors_{label} {team_errors}")
        if not segment["noisy"] and hardware_errors:
            print(f"FAIL: noiseless segment {number} has {hardware_errors} errors")
            failed = True
        for name, count in (("own model", own_errors), ("team model", team_errors)):
            if hardware_errors > BER_RATIO * count + BER_SLACK:
                print(f"FAIL: segment {number} has {hardware_errors} errors against {count} "
                      f"of the {name}")
                failed = True

        # Comparisons in output order, X before Y, skipping the first six steps
        x, y = encode(run)
        soft_x = np.array(segment["soft_x"][:run.size])
        soft_y = np.array(segment["soft_y"][:run.size])
        kept_x = np.array(segment["kept_x"][:run.size], dtype=bool)
        kept_y = np.array(segment["kept_y"][:run.size], dtype=bool)
        wrong_x = np.array(segment["channel_errors_x"][:run.size])
        wrong_y = np.array(segment["channel_errors_y"][:run.size])
        for step in range(6, run.size):
            if kept_x[step]:
                compared_reencoded.append(int(x[step] != int(soft_x[step] > 0)))
                compared_channel.append(int(wrong_x[step]))
            if kept_y[step]:
                compared_reencoded.append(int(y[step] != int(soft_y[step] > 0)))
                compared_channel.append(int(wrong_y[step]))

    close_windows()
    expected = np.array(windows_reencoded, dtype=np.int64)
    channel = np.array(windows_channel, dtype=np.int64)
    windows = expected.size
    print(f"METRIC ber_windows {ber.shape[0]}")
    print(f"METRIC ber_windows_expected {windows}")
    if ber.shape[0] != windows or np.any(ber[:, 1] != window) or np.any(ber[:, 0] != expected):
        print("FAIL: re-encoder windows differ from the re-encoded output")
        failed = True
    else:
        print(f"METRIC ber_channel_errors {int(channel.sum())}")
        print(f"METRIC ber_counted_errors {int(ber[:, 0].sum())}")
        print(f"METRIC ber_window_max_deviation {int(np.max(np.abs(ber[:, 0] - channel)))}")
        # Decoding errors move the count a little away from the channel's
        if np.any(np.abs(ber[:, 0] - channel) > WINDOW_SLACK + WINDOW_RATIO * channel):
            print("FAIL: a window count strays from the known channel errors")
            failed = True

    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
