#!/usr/bin/env python3
# =============================================================================
# check.py : rotator accuracy and residual common phase against the model
# =============================================================================
import os
import sys

import numpy as np

CELL_UNIT = 4096
ERROR_DB_LIMIT = -60.0
MODEL_PHASE_LIMIT_DEG = 0.05
RESIDUAL_LIMIT_DEG = 1.0
STEP_LIMIT_DEG = 0.3
DRIFT_RAD = 0.37
RATE_STEP_RAD = 0.8
RATE_STEP_SYMBOL = 10
STEP_RAD = np.deg2rad(5.0)
STEP_SYMBOL = 6
SETTLED_LIMIT_DEG = 1.0


def main():
    outdir = sys.argv[1]
    expected = np.loadtxt(os.path.join(outdir, "expected.txt"))
    result = np.loadtxt(os.path.join(outdir, "result.txt"), ndmin=2)
    with open(os.path.join(outdir, "symbols.txt")) as handle:
        symbols, carriers = map(int, handle.readline().split())
    if result.shape[0] != symbols * carriers:
        print(f"FAIL {result.shape[0]} cells for {symbols * carriers}")
        sys.exit(1)
    out = (result[:, 2] + 1j * result[:, 3]).reshape(symbols, carriers)
    model = (expected[:, 2] + 1j * expected[:, 3]).reshape(symbols, carriers)
    sent = (expected[:, 4] + 1j * expected[:, 5]).reshape(symbols, carriers)
    failed = False

    error_db = 10 * np.log10(np.mean(np.abs(out - model) ** 2) / CELL_UNIT ** 2)
    print(f"METRIC rotator_error_db {error_db:.2f}")
    if error_db > ERROR_DB_LIMIT:
        print(f"FAIL rotator error {error_db:.2f} dB above {ERROR_DB_LIMIT} dB")
        failed = True

    # Residual common phase against the channel seen on the first symbol
    channel_out = out[0] / sent[0]
    channel_model = model[0] / sent[0]
    residual = np.degrees(np.angle(np.sum(out * np.conj(channel_out * sent), axis=1)))
    residual_model = np.degrees(np.angle(np.sum(model * np.conj(channel_model * sent), axis=1)))
    for symbol in range(symbols):
        print(f"METRIC residual_phase_deg_sym{symbol} {residual[symbol]:.4f}")
    difference = np.max(np.abs(residual - residual_model))
    steps = np.max(np.abs(np.diff(residual)))
    print(f"METRIC residual_vs_model_deg_max {difference:.4f}")
    print(f"METRIC residual_step_deg_max {steps:.4f}")
    if difference > MODEL_PHASE_LIMIT_DEG:
        print(f"FAIL residual phase differs from the model by {difference:.3f} deg")
        failed = True
    if np.max(np.abs(residual)) > RESIDUAL_LIMIT_DEG:
        print(f"FAIL residual common phase {np.max(np.abs(residual)):.3f} deg")
        failed = True
    if steps > STEP_LIMIT_DEG:
        print(f"FAIL common phase step {steps:.3f} deg between symbols")
        failed = True

    # Accumulated common phase c_s, probed inside the unit, against the model.
    # An uncentred ramp would add 2*pi*852*W/2048 to it at every window move.
    phase = np.loadtxt(os.path.join(outdir, "phase.txt"), ndmin=1) * 360.0 / 65536.0
    model_phase = np.degrees(np.loadtxt(os.path.join(outdir, "model_phase.txt"), ndmin=1))
    if len(phase) != symbols:
        print(f"FAIL {len(phase)} phase readings for {symbols} symbols")
        sys.exit(1)
    phase_error = (phase - model_phase + 180.0) % 360.0 - 180.0
    print(f"METRIC common_phase_error_deg_max {np.max(np.abs(phase_error)):.4f}")
    if np.max(np.abs(phase_error)) > MODEL_PHASE_LIMIT_DEG:
        print(f"FAIL accumulated common phase differs from the model by "
              f"{np.max(np.abs(phase_error)):.3f} deg")
        failed = True

    # Bend b_s = c_s - smooth phase, carried with the cells, against the model.
    # The drift must go to the smooth phase, so the bend settles, the
    # one-symbol error at STEP_SYMBOL must stay in the bend, and the carrier
    # step at RATE_STEP_SYMBOL must go to the smooth phase at once.
    bend = np.loadtxt(os.path.join(outdir, "bend.txt"), ndmin=1) * 360.0 / 65536.0
    model_bend = np.degrees(np.loadtxt(os.path.join(outdir, "model_bend.txt"), ndmin=1))
    if len(bend) != symbols:
        print(f"FAIL {len(bend)} bend readings for {symbols} symbols")
        sys.exit(1)
    bend_error = (bend - model_bend + 180.0) % 360.0 - 180.0
    print(f"METRIC bend_error_deg_max {np.max(np.abs(bend_error)):.4f}")
    if np.max(np.abs(bend_error)) > MODEL_PHASE_LIMIT_DEG:
        print(f"FAIL bend differs from the model by {np.max(np.abs(bend_error)):.3f} deg")
        failed = True
    smooth = (phase - bend + 180.0) % 360.0 - 180.0
    smooth_turn = (np.diff(smooth) + 180.0) % 360.0 - 180.0
    for symbol in range(symbols):
        print(f"METRIC bend_deg_sym{symbol} {bend[symbol]:.3f}")
    settled = np.abs(smooth_turn[-1] - np.degrees(DRIFT_RAD + RATE_STEP_RAD))
    print(f"METRIC smooth_rate_error_deg_last {settled:.3f}")
    if settled > SETTLED_LIMIT_DEG:
        print(f"FAIL smooth phase turns {settled:.3f} deg a symbol away from the drift")
        failed = True
    jump = (bend[STEP_SYMBOL] - bend[STEP_SYMBOL - 1] - (bend[STEP_SYMBOL - 1] - bend[STEP_SYMBOL - 2]))
    print(f"METRIC bend_step_deg {jump:.3f}")
    if abs(jump - np.degrees(STEP_RAD)) > STEP_LIMIT_DEG:
        print(f"FAIL one-symbol error shows as {jump:.3f} deg in the bend")
        failed = True
    carried = np.max(np.abs(np.diff(bend[RATE_STEP_SYMBOL - 1:])))
    print(f"METRIC bend_move_after_rate_step_deg {carried:.3f}")
    if carried > STEP_LIMIT_DEG:
        print(f"FAIL bend moves by {carried:.3f} deg a symbol after the carrier step")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
