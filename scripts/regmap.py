#!/usr/bin/env python3
# =============================================================================
# regmap.py : register map source, writes C header and SV package
# =============================================================================
"""Write include/cdm_regs.h and dv/tb/cdm_regs_pkg.sv from the map below.

Run from the repository root:  python3 scripts/regmap.py
With --rst the register tables of the interface specification are printed.
With --check the outputs are compared with the files on disk.
"""

import argparse
import pathlib
import sys

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
# Field: (name, msb, lsb, access, reset, description)
# Access: RW, RO, W1C, WO (write-only, self-clearing, reads 0)
ID_VALUE = 0x43440100

REGISTERS = [
    ("ID", 0x000, "Block identification", [
        ("device", 31, 16, "RO", 0x4344, "Device code"),
        ("major", 15, 8, "RO", 0x01, "Major revision"),
        ("minor", 7, 0, "RO", 0x00, "Minor revision"),
    ]),
    ("CTRL", 0x004, "Datapath control", [
        ("acq_enable", 2, 2, "RW", 0, "1 runs the lock state machine, 0 holds it in IDLE"),
        ("retune", 1, 1, "WO", 0, "Write 1 to flush the datapath and restart from the correlator"),
        ("soft_reset", 0, 0, "RW", 0, "1 holds the datapath in flush"),
    ]),
    ("LOCK_STATE", 0x008, "Lock state machine", [
        ("lock", 8, 8, "RO", 0, "Copy of o_lock"),
        ("state", 2, 0, "RO", 0, "Lock state (section 8)"),
    ]),
    ("RESTART_COUNT", 0x00C, "Acquisition restarts", [
        ("count", 31, 0, "RO", 0, "Restarts by timeout, integer search failure or mode change"),
    ]),
    ("IRQ_RAW", 0x010, "Interrupt events, unmasked", [
        ("stat_done", 7, 7, "RO", 0, "Statistics window latched"),
        ("mer_done", 6, 6, "RO", 0, "Per-carrier MER result ready"),
        ("capture_done", 5, 5, "RO", 0, "Capture buffer filled"),
        ("tps_frame", 4, 4, "RO", 0, "TPS bits of a frame latched"),
        ("ber_done", 3, 3, "RO", 0, "Statistics (BER) window done"),
        ("fifo_drop", 2, 2, "RO", 0, "Packet dropped at the full FIFO"),
        ("lock_lost", 1, 1, "RO", 0, "Left the LOCKED state"),
        ("lock_gained", 0, 0, "RO", 0, "Entered the LOCKED state"),
    ]),
    ("IRQ_STATUS", 0x014, "Interrupt events, masked", [
        ("stat_done", 7, 7, "W1C", 0, "IRQ_RAW.stat_done and IRQ_ENABLE.stat_done"),
        ("mer_done", 6, 6, "W1C", 0, "IRQ_RAW.mer_done and IRQ_ENABLE.mer_done"),
        ("capture_done", 5, 5, "W1C", 0, "IRQ_RAW.capture_done and IRQ_ENABLE.capture_done"),
        ("tps_frame", 4, 4, "W1C", 0, "IRQ_RAW.tps_frame and IRQ_ENABLE.tps_frame"),
        ("ber_done", 3, 3, "W1C", 0, "IRQ_RAW.ber_done and IRQ_ENABLE.ber_done"),
        ("fifo_drop", 2, 2, "W1C", 0, "IRQ_RAW.fifo_drop and IRQ_ENABLE.fifo_drop"),
        ("lock_lost", 1, 1, "W1C", 0, "IRQ_RAW.lock_lost and IRQ_ENABLE.lock_lost"),
        ("lock_gained", 0, 0, "W1C", 0, "IRQ_RAW.lock_gained and IRQ_ENABLE.lock_gained"),
    ]),
    ("IRQ_ENABLE", 0x018, "Interrupt enables", [
        ("stat_done", 7, 7, "RW", 0, "Enable"),
        ("mer_done", 6, 6, "RW", 0, "Enable"),
        ("capture_done", 5, 5, "RW", 0, "Enable"),
        ("tps_frame", 4, 4, "RW", 0, "Enable"),
        ("ber_done", 3, 3, "RW", 0, "Enable"),
        ("fifo_drop", 2, 2, "RW", 0, "Enable"),
        ("lock_lost", 1, 1, "RW", 0, "Enable"),
        ("lock_gained", 0, 0, "RW", 0, "Enable"),
    ]),
    ("LOCK_CFG", 0x01C, "Lock conditions", [
        ("loop_wait", 6, 4, "RW", 7, "Loop lock detectors that LOOP waits for and LOCKED keeps, bit 0 carrier, 1 sampling, 2 timing"),
        ("need_frame", 0, 0, "RW", 0, "1 makes SYNC also wait for TPS frame sync"),
    ]),
    ("TX_CFG", 0x020, "Transmission parameters", [
        ("auto_mode", 24, 24, "RW", 0, "1 takes mode and guard from the correlator"),
        ("rate", 18, 16, "RW", 0, "0 1/2, 1 2/3, 2 3/4, 3 5/6, 4 7/8, 5 to 7 illegal"),
        ("constellation", 13, 12, "RW", 0, "0 QPSK, 1 16-QAM, 2 64-QAM, 3 illegal"),
        ("bandwidth", 9, 8, "RW", 0, "0 8 MHz, 1 7 MHz, 2 6 MHz, 3 5 MHz"),
        ("guard", 5, 4, "RW", 3, "0 1/32, 1 1/16, 2 1/8, 3 1/4"),
        ("mode", 0, 0, "RW", 0, "0 2K, 1 8K"),
    ]),
    ("GAIN_HOLD", 0x024, "Gain hold after the estimate fill", [
        ("tuner_band", 23, 16, "RW", 0xC0, "Level band beyond which the tuner word moves after fill, 1/64 dB"),
        ("bb_hyst", 15, 8, "RW", 0x08, "Hysteresis of the in-band hold band, 1/64 dB"),
        ("bb_band", 7, 0, "RW", 0x20, "Level band within which the in-band gain holds after fill, 1/64 dB"),
    ]),
    ("AGC_CFG", 0x030, "Tuner AGC loop", [
        ("agc_gain_shift", 27, 24, "RW", 4, "Loop gain, 2^-n"),
        ("agc_window_log2", 19, 16, "RW", 10, "Power window, 2^n ADC samples"),
        ("agc_target", 11, 0, "RW", 0x0E0, "ADC power target, 1/16 dB below full scale"),
    ]),
    ("AGC_LOCK", 0x034, "Tuner AGC lock and hold", [
        ("dc_shift", 27, 24, "RW", 12, "DC removal time constant, 2^n ADC samples"),
        ("agc_hold", 16, 16, "RW", 0, "1 freezes o_agc_gain"),
        ("agc_lock_band", 7, 0, "RW", 0x10, "Lock band around the target, 1/16 dB"),
    ]),
    ("AGC_INIT", 0x038, "Tuner AGC initial gain", [
        ("agc_gain_init", 11, 0, "RW", 0x800, "o_agc_gain after reset and after a restart through AGC"),
    ]),
    ("BB_CFG", 0x03C, "In-band digital gain", [
        ("bb_target", 11, 0, "RW", 0x157, "In-band RMS target after the channel filter"),
    ]),
    ("ACQ_CFG", 0x040, "Cyclic-prefix correlator", [
        ("acq_avg_log2", 27, 24, "RW", 2, "Fractional offset average, 2^n symbols"),
        ("acq_confirm", 19, 16, "RW", 2, "Consistent periods to win"),
        ("acq_margin", 15, 8, "RW", 0x14, "Winner over runner-up, 1/16 per LSB"),
        ("acq_edge_frac", 7, 0, "RW", 0xC0, "Leading-edge level, 1/256 of the peak, below 171 illegal"),
    ]),
    ("INT_CFG", 0x044, "Integer offset search", [
        ("int_ratio", 7, 0, "RW", 0x20, "Best over second, 1/16 per LSB"),
    ]),
    ("CHEST_CFG", 0x048, "Channel estimator", [
        ("phase_run", 27, 24, "RW", 4, "Disagreeing symbols in a row that drop the pilot phase, 0 illegal"),
        ("interp_force", 20, 20, "RW", 0, "1 uses interp_set, 0 follows the measured extent"),
        ("interp_set", 17, 16, "RW", 0, "Frequency interpolator coefficient set"),
        ("pilot_seed", 10, 0, "RW", 0x000, "Pilot PRBS seed, loaded by firmware, 0 illegal"),
    ]),
    ("OUTER_CFG", 0x04C, "Viterbi and outer decoder", [
        ("sync_confirm", 11, 8, "RW", 3, "Confirmed sync bytes to gain sync"),
        ("ber_window_log2", 4, 0, "RW", 20, "BER window, 2^n compared bits"),
    ]),
    ("ED_SEED", 0x050, "Energy dispersal", [
        ("ed_seed", 14, 0, "RW", 0x0000, "Descrambler seed, loaded by firmware, 0 illegal"),
    ]),
    ("TPS_SYNC", 0x054, "TPS frame sync", [
        ("tps_sync_word", 15, 0, "RW", 0x0000, "TPS sync word, its inverse also matches, 0 illegal"),
    ]),
    ("TPS_CFG", 0x058, "TPS frame sync", [
        ("frame_num_pos", 22, 16, "RW", 23, "First of the two frame-number bits, s1 to s66"),
        ("frame_miss", 11, 8, "RW", 2, "Frames with no sync word match to lose frame sync, 0 illegal"),
        ("frame_confirm", 3, 0, "RW", 2, "Frames with a sync word match to gain frame sync, 0 illegal"),
    ]),
    ("OUTER_SYNC", 0x05C, "Outer sync hold", [
        ("sync_other", 11, 8, "RW", 3, "Confirmations of another phase that move sync to it while it is held, 0 illegal"),
        ("sync_hold", 7, 0, "RW", 0x80, "Packets with no sync byte at the kept phase that lose sync, 4 per LSB, 0 illegal"),
    ]),
    ("TICK_CLOCKS", 0x060, "Timeout tick before FFT windows run", [
        ("clocks", 19, 0, "RW", 92160, "Clocks per tick in AGC and CP search, 0 illegal"),
    ]),
    ("TO_AGC", 0x064, "Timeout, AGC settling", [
        ("symbols", 15, 0, "RW", 200, "Ticks, 0 illegal"),
    ]),
    ("TO_CP", 0x068, "Timeout, cyclic-prefix search", [
        ("symbols", 15, 0, "RW", 200, "Ticks, 0 illegal"),
    ]),
    ("TO_INT", 0x06C, "Timeout, integer search", [
        ("symbols", 15, 0, "RW", 200, "Symbols, 0 illegal"),
    ]),
    ("TO_LOOP", 0x070, "Timeout, loop convergence and pilot phase", [
        ("symbols", 15, 0, "RW", 200, "Symbols, 0 illegal"),
    ]),
    ("TO_FILL", 0x074, "Timeout, channel estimate fill", [
        ("symbols", 15, 0, "RW", 200, "Symbols, 0 illegal"),
    ]),
    ("TO_SYNC", 0x078, "Timeout, outer sync", [
        ("symbols", 15, 0, "RW", 256, "Symbols, 0 illegal"),
    ]),
    ("FE_STATUS", 0x080, "Front end status", [
        ("agc_lock", 31, 31, "RO", 0, "Tuner AGC locked"),
        ("agc_gain", 27, 16, "RO", 0x800, "Present tuner gain word"),
        ("adc_power", 11, 0, "RO", 0, "ADC power, 1/16 dB below full scale"),
    ]),
    ("FE_CLIP_COUNT", 0x084, "ADC clips", [
        ("count", 31, 0, "RO", 0, "Clipped ADC samples"),
    ]),
    ("ACQ_STATUS", 0x088, "Acquisition status", [
        ("int_offset", 20, 16, "RO", 0, "Integer offset, spacings, two's complement"),
        ("int_fail", 13, 13, "RO", 0, "Integer search ratio test failed"),
        ("int_done", 12, 12, "RO", 0, "Integer search done"),
        ("guard", 9, 8, "RO", 0, "Detected guard"),
        ("mode", 4, 4, "RO", 0, "Detected mode"),
        ("found", 0, 0, "RO", 0, "Timing, mode and guard decided"),
    ]),
    ("FFT_OVERRUN", 0x08C, "FFT overruns", [
        ("count", 31, 0, "RO", 0, "Symbols dropped at the FFT input"),
    ]),
    ("CHEST_STATUS", 0x090, "Channel estimator status", [
        ("est_valid", 2, 2, "RO", 0, "Pilot history full"),
        ("pilot_phase_fail", 1, 1, "RO", 0, "Running pilot phase check disagreed"),
        ("pilot_phase_ok", 0, 0, "RO", 0, "Scattered-pilot phase decided"),
    ]),
    ("SDM_ERASED", 0x094, "Erased symbols", [
        ("count", 31, 0, "RO", 0, "Symbols with the wrong data-cell count"),
    ]),
    ("BER_ERRORS", 0x098, "Pre-Viterbi errors", [
        ("count", 31, 0, "RO", 0, "Channel bit errors in the last window"),
    ]),
    ("BER_BITS", 0x09C, "Pre-Viterbi compared bits", [
        ("count", 31, 0, "RO", 0, "Compared bits in the last window"),
    ]),
    ("OUTER_STATUS", 0x0A0, "Outer decoder status", [
        ("sync", 0, 0, "RO", 0, "Sync byte search locked"),
    ]),
    ("PACKET_COUNT", 0x0A4, "Packets", [
        ("count", 31, 0, "RO", 0, "Packets decoded"),
    ]),
    ("CORRECTED_BYTES", 0x0A8, "RS corrected bytes", [
        ("count", 31, 0, "RO", 0, "Bytes corrected"),
    ]),
    ("CORRECTED_BITS", 0x0AC, "RS corrected bits", [
        ("count", 31, 0, "RO", 0, "Bits corrected"),
    ]),
    ("UNCORRECTABLE", 0x0B0, "RS failures", [
        ("count", 31, 0, "RO", 0, "Uncorrectable packets"),
    ]),
    ("DROP_COUNT", 0x0B4, "FIFO drops", [
        ("count", 31, 0, "RO", 0, "Packets dropped at the full FIFO"),
    ]),
    ("GAIN_CHANGES", 0x0B8, "Gain changes after the estimate fill", [
        ("tuner", 31, 16, "RO", 0, "Tuner word changes, saturating"),
        ("in_band", 15, 0, "RO", 0, "In-band gain steps, saturating"),
    ]),
    ("TPS_STATUS", 0x0C0, "TPS and frame status", [
        ("phase_mismatch", 8, 8, "RO", 0, "Frame position disagrees with the scattered-pilot phase"),
        ("frame_number", 5, 4, "RO", 0, "Frame number of the last latched frame"),
        ("superframe_sync", 1, 1, "RO", 0, "Frame numbers follow each other"),
        ("frame_sync", 0, 0, "RO", 0, "TPS frame sync"),
    ]),
    ("TPS_BITS0", 0x0C4, "TPS bits s1 to s32", [
        ("bits", 31, 0, "RO", 0, "Bit i holds s(i+1) of the last latched frame"),
    ]),
    ("TPS_BITS1", 0x0C8, "TPS bits s33 to s64", [
        ("bits", 31, 0, "RO", 0, "Bit i holds s(i+33) of the last latched frame"),
    ]),
    ("TPS_BITS2", 0x0CC, "TPS bits s65 to s67", [
        ("bits", 2, 0, "RO", 0, "Bit i holds s(i+65) of the last latched frame"),
    ]),
    ("TPS_FRAMES", 0x0D0, "TPS frames latched", [
        ("count", 31, 0, "RO", 0, "Frames latched"),
    ]),
    ("CAR_GAIN", 0x100, "Carrier loop gains", [
        ("trk_kr", 31, 28, "RW", 10, "Ramp gain when locked, 2^-n, 15 turns it off"),
        ("trk_ki", 27, 24, "RW", 6, "Integral gain when locked, 2^-n, 15 turns it off"),
        ("trk_kp", 19, 16, "RW", 4, "Proportional gain when locked, 2^-n, 15 turns it off"),
        ("acq_kr", 15, 12, "RW", 5, "Ramp gain before lock, 2^-n, 15 turns it off"),
        ("acq_ki", 11, 8, "RW", 2, "Integral gain before lock, 2^-n, 15 turns it off"),
        ("acq_kp", 3, 0, "RW", 2, "Proportional gain before lock, 2^-n, 15 turns it off"),
    ]),
    ("CAR_LOCK", 0x104, "Carrier loop lock detector", [
        ("count", 23, 16, "RW", 24, "Symbols under the threshold to lock, 0 illegal"),
        ("threshold", 15, 0, "RW", 1024, "Filtered error magnitude for lock"),
    ]),
    ("CAR_ERROR", 0x108, "Carrier loop error", [
        ("error", 31, 0, "RO", 0, "Last loop error, two's complement"),
    ]),
    ("CAR_INTEG", 0x10C, "Carrier loop integrator", [
        ("integ", 31, 0, "RO", 0, "Integrator, two's complement"),
    ]),
    ("SAM_GAIN", 0x110, "Sampling loop gains", [
        ("trk_kr", 31, 28, "RW", 15, "Ramp gain when locked, 2^-n, 15 turns it off"),
        ("trk_ki", 27, 24, "RW", 4, "Integral gain when locked, 2^-n, 15 turns it off"),
        ("trk_kp", 19, 16, "RW", 3, "Proportional gain when locked, 2^-n, 15 turns it off"),
        ("acq_kr", 15, 12, "RW", 15, "Ramp gain before lock, 2^-n, 15 turns it off"),
        ("acq_ki", 11, 8, "RW", 2, "Integral gain before lock, 2^-n, 15 turns it off"),
        ("acq_kp", 3, 0, "RW", 2, "Proportional gain before lock, 2^-n, 15 turns it off"),
    ]),
    ("SAM_LOCK", 0x114, "Sampling loop lock detector", [
        ("count", 23, 16, "RW", 8, "Symbols under the threshold to lock, 0 illegal"),
        ("threshold", 15, 0, "RW", 512, "Filtered error magnitude for lock"),
    ]),
    ("SAM_ERROR", 0x118, "Sampling loop error", [
        ("error", 31, 0, "RO", 0, "Last loop error, two's complement"),
    ]),
    ("SAM_INTEG", 0x11C, "Sampling loop integrator", [
        ("integ", 31, 0, "RO", 0, "Integrator, two's complement"),
    ]),
    ("TIM_GAIN", 0x120, "Timing loop gains", [
        ("trk_kr", 31, 28, "RW", 15, "Ramp gain when locked, 2^-n, 15 turns it off"),
        ("trk_ki", 27, 24, "RW", 15, "Integral gain when locked, 2^-n, 15 turns it off"),
        ("trk_kp", 19, 16, "RW", 2, "Proportional gain when locked, 2^-n, 0 illegal, 15 turns it off"),
        ("acq_kr", 15, 12, "RW", 15, "Ramp gain before lock, 2^-n, 15 turns it off"),
        ("acq_ki", 11, 8, "RW", 15, "Integral gain before lock, 2^-n, 15 turns it off"),
        ("acq_kp", 3, 0, "RW", 1, "Proportional gain before lock, 2^-n, 0 illegal, 15 turns it off"),
    ]),
    ("TIM_LOCK", 0x124, "Timing loop lock detector", [
        ("count", 23, 16, "RW", 8, "Profiles under the threshold to lock, 0 illegal"),
        ("threshold", 15, 0, "RW", 16, "Filtered error magnitude for lock"),
    ]),
    ("TIM_ERROR", 0x128, "Timing loop error", [
        ("error", 31, 0, "RO", 0, "Last loop error, two's complement"),
    ]),
    ("TIM_INTEG", 0x12C, "Timing loop integrator", [
        ("integ", 31, 0, "RO", 0, "Integrator, two's complement"),
    ]),
    ("TIM_CFG", 0x130, "Timing loop and extent", [
        ("hold", 15, 12, "RW", 8, "Profiles an extent edge is held after its path was last seen, 0 turns the hold off"),
        ("max_step", 11, 8, "RW", 4, "Largest window move per profile, samples, 0 illegal"),
        ("level", 7, 0, "RW", 0x10, "Extent level, 1/256 of the peak tap power"),
    ]),
    ("LOOP_STATUS", 0x134, "Tracking loop status", [
        ("win_shift", 28, 16, "RO", 0, "Accumulated window shift W, modulo Nu"),
        ("tim_fit", 3, 3, "RO", 0, "Every tap above the hold level of the latest profile lies inside the guard span"),
        ("tim_lock", 2, 2, "RO", 0, "Timing loop locked"),
        ("sam_lock", 1, 1, "RO", 0, "Sampling loop locked"),
        ("car_lock", 0, 0, "RO", 0, "Carrier loop locked"),
    ]),
    ("EXTENT", 0x138, "Measured channel extent", [
        ("valid", 31, 31, "RO", 0, "A profile has been measured"),
        ("span", 28, 16, "RO", 0, "Extent, samples"),
        ("centre", 13, 0, "RO", 0, "Middle of the extent in the window frame, samples, two's complement"),
    ]),
    ("NCO_WORD", 0x13C, "Applied NCO word", [
        ("word", 31, 0, "RO", 0, "Carrier spacings, 16 fraction bits, sign-extended"),
    ]),
    ("SFO_WORD", 0x140, "Applied sampling trim", [
        ("word", 31, 0, "RO", 0, "Rate trim, 2^-24 per LSB, sign-extended"),
    ]),
    ("INTERP_THR0", 0x144, "Interpolator set thresholds", [
        ("thr1", 28, 16, "RW", 0x40, "Extent above which set 2 or higher is used, samples"),
        ("thr0", 12, 0, "RW", 0x20, "Extent above which set 1 or higher is used, samples"),
    ]),
    ("INTERP_THR1", 0x148, "Interpolator set threshold", [
        ("thr2", 12, 0, "RW", 0x100, "Extent above which set 3 is used, samples"),
    ]),
    ("CAR_DET", 0x150, "Carrier error accumulation and detector window", [
        ("acc_log2", 11, 8, "RW", 0, "Leak of the accumulated pilot products when locked, 2^-n, 0 takes each symbol alone"),
        ("window_log2", 3, 0, "RW", 4, "Locked detector filter, 2^-n, 4 to 8"),
    ]),
    ("SAM_DET", 0x154, "Sampling error accumulation and detector window", [
        ("acc_log2", 11, 8, "RW", 0, "Leak of the accumulated half-band products when locked, 2^-n, 0 takes each symbol alone"),
        ("window_log2", 3, 0, "RW", 4, "Locked detector filter, 2^-n, 4 to 8"),
    ]),
    ("DOPPLER", 0x158, "Measured Doppler spread", [
        ("valid", 31, 31, "RO", 0, "The coherence sums have filled"),
        ("spread", 15, 0, "RO", 0, "Doppler frequency times the symbol duration, 2^-16, saturating"),
    ]),
    ("DOPPLER_CFG", 0x15C, "Doppler measurement", [
        ("avg_log2", 3, 0, "RW", 8, "Average of the pilot coherence sums, 2^n symbols"),
    ]),
    ("TIM_ANCHOR", 0x160, "Profile read-range anchor", [
        ("read_margin", 23, 16, "RW", 0x10, "Lead in mean delay that moves the anchor to another reading, samples at the 2K scale"),
        ("read_log2", 11, 8, "RW", 5, "Centroid reading over 2^n symbols, 0 turns the reading check off, 9 to 15 illegal"),
        ("forget", 7, 0, "RW", 64, "Profiles the earliest path must be absent before the anchor moves later, 0 illegal"),
    ]),
    ("TIM_READING", 0x164, "Profile reading by the correlator centroid", [
        ("valid", 31, 31, "RO", 0, "A centroid has been gathered"),
        ("moves", 23, 16, "RO", 0, "Anchor moves made by the reading check, saturating"),
        ("centroid", 13, 0, "RO", 0, "Centroid of the correlator metric in the window frame, samples, two's complement"),
    ]),
    ("MER_CFG", 0x180, "MER measurement", [
        ("decision_corr", 16, 16, "RW", 1, "1 removes the decision bias of the raw MER before the correction registers"),
        ("carrier_log2", 11, 8, "RW", 4, "Per-carrier MER over 2^n symbols, 11 to 15 illegal"),
        ("avg_log2", 3, 0, "RW", 2, "Averaged MER over 2^n symbols, 9 to 15 illegal"),
    ]),
    ("MEAS_CMD", 0x184, "Measurement commands", [
        ("capture_start", 1, 1, "WO", 0, "Write 1 to capture the next symbol"),
        ("carrier_arm", 0, 0, "WO", 0, "Write 1 to start a per-carrier MER measurement"),
    ]),
    ("MER_CORR0", 0x188, "MER correction, QPSK and 16-QAM", [
        ("qam16", 31, 16, "RW", 0, "16-QAM correction, 1/256 dB, two's complement"),
        ("qpsk", 15, 0, "RW", 0, "QPSK correction, 1/256 dB, two's complement"),
    ]),
    ("MER_CORR1", 0x18C, "MER correction, 64-QAM", [
        ("qam64", 15, 0, "RW", 0, "64-QAM correction, 1/256 dB, two's complement"),
    ]),
    ("MER_SYMBOL", 0x190, "MER of the last symbol", [
        ("valid", 31, 31, "RO", 0, "A symbol has been measured"),
        ("db", 15, 0, "RO", 0, "MER, 1/256 dB"),
    ]),
    ("MER_AVERAGE", 0x194, "Averaged MER", [
        ("valid", 31, 31, "RO", 0, "An average is complete"),
        ("db", 15, 0, "RO", 0, "MER, 1/256 dB"),
    ]),
    ("MER_SIGNAL", 0x198, "MER signal sum", [
        ("sum", 31, 0, "RO", 0, "Signal sum of the last symbol, scale in the datasheet"),
    ]),
    ("MER_ERROR", 0x19C, "MER error sum", [
        ("sum", 31, 0, "RO", 0, "Error sum of the last symbol, same scale"),
    ]),
    ("NOISE_VAR", 0x1A0, "Noise variance", [
        ("var", 31, 0, "RO", 0, "Mean error power per data cell, scale in the datasheet"),
    ]),
    ("MEAS_STATUS", 0x1A4, "Measurement status", [
        ("capture_busy", 2, 2, "RO", 0, "Capture armed or filling"),
        ("carrier_done", 1, 1, "RO", 0, "Per-carrier MER result held"),
        ("carrier_busy", 0, 0, "RO", 0, "Per-carrier MER accumulating"),
    ]),
    ("EST_NOISE0", 0x1A8, "Estimate noise correction, set 0", [
        ("scale", 31, 16, "RW", 0x8000, "NOISE_VAR factor for set 0, 2^-15 per LSB"),
        ("db", 15, 0, "RW", 0, "MER correction for set 0, 1/256 dB, two's complement"),
    ]),
    ("EST_NOISE1", 0x1AC, "Estimate noise correction, set 1", [
        ("scale", 31, 16, "RW", 0x8000, "NOISE_VAR factor for set 1, 2^-15 per LSB"),
        ("db", 15, 0, "RW", 0, "MER correction for set 1, 1/256 dB, two's complement"),
    ]),
    ("CAPTURE_CFG", 0x1B0, "Capture buffer", [
        ("start", 28, 16, "RW", 0, "First carrier, or first tap of the impulse response"),
        ("stride", 15, 8, "RW", 1, "Carrier or tap step, 0 illegal"),
        ("kind", 1, 0, "RW", 0, "0 equalized data cells, 1 channel estimates, 2 impulse response, 3 illegal"),
    ]),
    ("EST_NOISE2", 0x1B4, "Estimate noise correction, set 2", [
        ("scale", 31, 16, "RW", 0x8000, "NOISE_VAR factor for set 2, 2^-15 per LSB"),
        ("db", 15, 0, "RW", 0, "MER correction for set 2, 1/256 dB, two's complement"),
    ]),
    ("EST_NOISE3", 0x1B8, "Estimate noise correction, set 3", [
        ("scale", 31, 16, "RW", 0x8000, "NOISE_VAR factor for set 3, 2^-15 per LSB"),
        ("db", 15, 0, "RW", 0, "MER correction for set 3, 1/256 dB, two's complement"),
    ]),
    ("IR_DROPS", 0x1BC, "Impulse-response requests dropped", [
        ("count", 31, 0, "RO", 0, "Requests that found the impulse-response memory busy"),
    ]),
    ("STAT_CFG", 0x1C0, "Statistics window", [
        ("symbols", 15, 0, "RW", 68, "Window length, symbols, 0 illegal"),
    ]),
    ("STAT_BER_ERRORS", 0x1C4, "Statistics, channel bit errors", [
        ("count", 31, 0, "RO", 0, "Channel bit errors in the last window"),
    ]),
    ("STAT_BER_BITS", 0x1C8, "Statistics, compared bits", [
        ("count", 31, 0, "RO", 0, "Compared bits in the last window"),
    ]),
    ("STAT_RS_BYTES", 0x1CC, "Statistics, corrected bytes", [
        ("count", 31, 0, "RO", 0, "Corrected bytes in the last window"),
    ]),
    ("STAT_RS_BITS", 0x1D0, "Statistics, corrected bits", [
        ("count", 31, 0, "RO", 0, "Corrected bits in the last window"),
    ]),
    ("STAT_UNCORRECTABLE", 0x1D4, "Statistics, uncorrectable packets", [
        ("count", 31, 0, "RO", 0, "Uncorrectable packets in the last window"),
    ]),
    ("STAT_PACKETS", 0x1D8, "Statistics, packets", [
        ("count", 31, 0, "RO", 0, "Packets in the last window"),
    ]),
    ("STAT_DROPS", 0x1DC, "Statistics, dropped packets", [
        ("count", 31, 0, "RO", 0, "Dropped packets in the last window"),
    ]),
]

# Field values that answer PSLVERR: (register, field, description, predicate)
ILLEGAL = [
    ("TX_CFG", "constellation", "3", lambda v: v == 3),
    ("TX_CFG", "rate", "5 to 7", lambda v: v >= 5),
    ("CHEST_CFG", "pilot_seed", "0", lambda v: v == 0),
    ("ED_SEED", "ed_seed", "0", lambda v: v == 0),
    ("TPS_SYNC", "tps_sync_word", "0", lambda v: v == 0),
    ("ACQ_CFG", "acq_edge_frac", "0 to 170", lambda v: v <= 170),
    ("TICK_CLOCKS", "clocks", "0", lambda v: v == 0),
    ("TPS_CFG", "frame_confirm", "0", lambda v: v == 0),
    ("TPS_CFG", "frame_miss", "0", lambda v: v == 0),
    ("TPS_CFG", "frame_num_pos", "0, 67 to 127", lambda v: v == 0 or v >= 67),
] + [(name, "symbols", "0", lambda v: v == 0)
     for name in ("TO_AGC", "TO_CP", "TO_INT", "TO_LOOP", "TO_FILL", "TO_SYNC")] + [
    ("CAR_LOCK", "count", "0", lambda v: v == 0),
    ("SAM_LOCK", "count", "0", lambda v: v == 0),
    ("TIM_LOCK", "count", "0", lambda v: v == 0),
    ("TIM_GAIN", "acq_kp", "0", lambda v: v == 0),
    ("TIM_GAIN", "trk_kp", "0", lambda v: v == 0),
    ("TIM_CFG", "max_step", "0", lambda v: v == 0),
    ("CAR_DET", "window_log2", "0 to 3, 9 to 15", lambda v: v <= 3 or v >= 9),
    ("SAM_DET", "window_log2", "0 to 3, 9 to 15", lambda v: v <= 3 or v >= 9),
    ("TIM_ANCHOR", "forget", "0", lambda v: v == 0),
    ("TIM_ANCHOR", "read_log2", "9 to 15", lambda v: v >= 9),
    ("CHEST_CFG", "phase_run", "0", lambda v: v == 0),
    ("OUTER_SYNC", "sync_other", "0", lambda v: v == 0),
    ("OUTER_SYNC", "sync_hold", "0", lambda v: v == 0),
    ("MER_CFG", "carrier_log2", "11 to 15", lambda v: v >= 11),
    ("MER_CFG", "avg_log2", "9 to 15", lambda v: v >= 9),
    ("CAPTURE_CFG", "stride", "0", lambda v: v == 0),
    ("CAPTURE_CFG", "kind", "3", lambda v: v == 3),
    ("STAT_CFG", "symbols", "0", lambda v: v == 0),
]

# Tables: (name, base, words, entry bits, holder, table_id)
TABLES = [
    ("CP_2K", 0x02000, 45, 13, "cdm_ctrl", None),
    ("CP_8K", 0x02400, 177, 13, "cdm_ctrl", None),
    ("TPS_2K", 0x02800, 17, 13, "cdm_ctrl", None),
    ("TPS_8K", 0x02C00, 68, 13, "cdm_ctrl", None),
    ("PERM_QPSK", 0x04000, 252, 32, "cdm_sdm", "TABLE_PERM_QPSK"),
    ("PERM_16QAM", 0x04800, 504, 32, "cdm_sdm", "TABLE_PERM_16QAM"),
    ("PERM_64QAM", 0x05000, 756, 32, "cdm_sdm", "TABLE_PERM_64QAM"),
    ("HQ_2K", 0x08000, 1512, 32, "cdm_sdm", "TABLE_HQ_2K"),
    ("HQ_8K", 0x10000, 6048, 32, "cdm_sdm", "TABLE_HQ_8K"),
    ("INTERP", 0x20000, 2048, 32, "cdm_chest", "TABLE_INTERP"),
    ("CARRIER_MER", 0x30000, 6817, 32, "cdm_eqm", "TABLE_CARRIER_MER"),
    ("CAPTURE", 0x38000, 4096, 32, "cdm_eqm", "TABLE_CAPTURE"),
]

# Reserved windows, unmapped in this release
RESERVED = []

LOCK_STATES = [
    ("IDLE", 0, "Acquisition disabled or soft reset held"),
    ("AGC", 1, "Tuner AGC settling"),
    ("CP_SEARCH", 2, "Cyclic-prefix search"),
    ("INT_SEARCH", 3, "Integer offset search"),
    ("LOOP", 4, "Loop convergence and scattered-pilot phase"),
    ("FILL", 5, "Channel estimate fill"),
    ("SYNC", 6, "Outer sync"),
    ("LOCKED", 7, "Locked"),
]


# -----------------------------------------------------------------------------
# Derived values
# -----------------------------------------------------------------------------
def field_mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def reg_summary(fields):
    reset = rw = ro = w1c = wo = 0
    for _, msb, lsb, access, value, _ in fields:
        mask = field_mask(msb, lsb)
        reset |= (value << lsb) & mask
        if access == "RW":
            rw |= mask
        elif access == "RO":
            ro |= mask
        elif access == "W1C":
            w1c |= mask
        elif access == "WO":
            wo |= mask
    return reset, rw, ro, w1c, wo


def check_map():
    offsets = set()
    for name, offset, _, fields in REGISTERS:
        assert offset % 4 == 0 and offset < 0x1000, name
        assert offset not in offsets, name
        offsets.add(offset)
        used = 0
        for fname, msb, lsb, _, value, _ in fields:
            mask = field_mask(msb, lsb)
            assert not used & mask, (name, fname)
            assert value < (1 << (msb - lsb + 1)), (name, fname)
            used |= mask
    assert reg_summary(REGISTERS[0][3])[0] == ID_VALUE
    for name, fname, _, _ in ILLEGAL:
        fields = {f[0]: f for f in REGISTERS_BY_NAME[name][3]}
        assert fname in fields and fields[fname][3] == "RW", (name, fname)


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
def banner(comment, name, text):
    rule = comment + " " + "=" * (77 - len(comment))
    return [rule, f"{comment} {name} : {text}", rule]


def c_header():
    lines = banner("//", "cdm_regs.h", "register map, generated by scripts/regmap.py")
    lines += ["", "#ifndef CDM_REGS_H", "#define CDM_REGS_H", ""]

    def define(name, value):
        lines.append(f"#define {name:<44} {value}")

    for name, offset, text, fields in REGISTERS:
        reset = reg_summary(fields)[0]
        lines.append(f"// {text}")
        define(f"CDM_{name}", f"0x{offset:05X}u")
        define(f"CDM_{name}_RESET", f"0x{reset:08X}u")
        for fname, msb, lsb, _, _, _ in fields:
            stem = f"CDM_{name}_{fname.upper()}"
            define(f"{stem}_SHIFT", f"{lsb}u")
            define(f"{stem}_MASK", f"0x{field_mask(msb, lsb):08X}u")
        lines.append("")

    lines.append("// Configuration tables, byte base and length in words")
    for name, base, words, _, _, _ in TABLES:
        define(f"CDM_TABLE_{name}_BASE", f"0x{base:05X}u")
        define(f"CDM_TABLE_{name}_WORDS", f"{words}u")
    lines.append("")

    lines.append("// Lock states")
    for name, value, _ in LOCK_STATES:
        define(f"CDM_LOCK_STATE_{name}", f"{value}u")
    lines.append("")

    lines.append("// Interrupt bits")
    for fname, msb, _, _, _, _ in REGISTERS_BY_NAME["IRQ_RAW"][3]:
        define(f"CDM_IRQ_{fname.upper()}", f"(1u << {msb})")
    lines += ["", "#endif", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# SystemVerilog package
# -----------------------------------------------------------------------------
def sv_package():
    lines = banner("//", "cdm_regs_pkg.sv", "register constants, generated by scripts/regmap.py")
    lines += ["", "package cdm_regs_pkg;", ""]

    def param(kind, name, value):
        lines.append(f"  localparam {kind} {name:<40} = {value};")

    for name, offset, _, fields in REGISTERS:
        reset, rw, ro, w1c, wo = reg_summary(fields)
        param("int unsigned", f"{name}", f"32'h{offset:05X}")
        param("logic [31:0]", f"{name}_RESET", f"32'h{reset:08X}")
        for fname, msb, lsb, _, _, _ in fields:
            param("int unsigned", f"{name}_{fname.upper()}_SHIFT", f"{lsb}")
            param("logic [31:0]", f"{name}_{fname.upper()}_MASK",
                  f"32'h{field_mask(msb, lsb):08X}")
        lines.append("")

    lines.append("  // Register list")
    count = len(REGISTERS)
    param("int unsigned", "REG_COUNT", f"{count}")
    columns = [
        ("REG_OFFSET", lambda r: r[1]),
        ("REG_RESET", lambda r: reg_summary(r[3])[0]),
        ("REG_RW_MASK", lambda r: reg_summary(r[3])[1]),
        ("REG_RO_MASK", lambda r: reg_summary(r[3])[2]),
        ("REG_W1C_MASK", lambda r: reg_summary(r[3])[3]),
        ("REG_WO_MASK", lambda r: reg_summary(r[3])[4]),
    ]
    for column, getter in columns:
        lines.append(f"  localparam logic [31:0] {column}[REG_COUNT] = '{{")
        values = [f"      32'h{getter(r):08X}" for r in REGISTERS]
        lines.append(",\n".join(values))
        lines.append("  };")
    lines.append("")

    lines.append("  // Configuration tables")
    param("int unsigned", "TABLE_COUNT", f"{len(TABLES)}")
    for name, base, words, bits, _, _ in TABLES:
        param("int unsigned", f"TABLE_{name}_BASE", f"32'h{base:05X}")
        param("int unsigned", f"TABLE_{name}_WORDS", f"{words}")
        param("int unsigned", f"TABLE_{name}_BITS", f"{bits}")
    for name, base, _ in RESERVED:
        param("int unsigned", f"RESERVED_{name}_BASE", f"32'h{base:05X}")
    lines.append("")

    lines.append("  // Lock states")
    for name, value, _ in LOCK_STATES:
        param("int unsigned", f"LOCK_STATE_{name}", f"{value}")
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Specification tables
# -----------------------------------------------------------------------------
def rst_table(caption, header, rows):
    widths = [max(len(str(x)) for x in column) for column in zip(header, *rows)]
    rule = "   " + "  ".join("=" * w for w in widths)

    def line(row):
        return ("   " + "  ".join(str(x).ljust(w) for x, w in zip(row, widths))).rstrip()

    out = [f".. table:: {caption}", "", rule, line(header), rule]
    out += [line(row) for row in rows]
    out += [rule, ""]
    return "\n".join(out)


GROUPS = [
    ("Control, lock state and interrupt registers", 0x000, 0x020),
    ("Configuration registers", 0x020, 0x060),
    ("Timeout registers", 0x060, 0x080),
    ("Status and counter registers", 0x080, 0x0C0),
    ("TPS and frame registers", 0x0C0, 0x100),
    ("Tracking loop registers", 0x100, 0x180),
    ("Measurement registers", 0x180, 0x1C0),
    ("Statistics registers", 0x1C0, 0x1000),
]


def illegal_rows():
    # neighbours with the same field and values share a row
    rows = []
    for name, fname, text, _ in ILLEGAL:
        if rows and rows[-1][1:] == [fname, text]:
            rows[-1][0].append(name)
        else:
            rows.append([[name], fname, text])
    return [(", ".join(names), fname, text) for names, fname, text in rows]


def rst_tables():
    rows = []
    for name, offset, text, fields in REGISTERS:
        rows.append((f"0x{offset:03X}", name, text, f"0x{reg_summary(fields)[0]:08X}"))
    out = [rst_table("Register offsets", ("Offset", "Register", "Function", "Reset"), rows)]
    for caption, low, high in GROUPS:
        rows = []
        for name, offset, text, fields in REGISTERS:
            if not low <= offset < high:
                continue
            for fname, msb, lsb, access, value, desc in fields:
                bits = f"{msb}" if msb == lsb else f"{msb}:{lsb}"
                rows.append((name, bits, fname, access, f"0x{value:X}", desc))
        out.append(rst_table(caption, ("Register", "Bits", "Field", "Access", "Reset", "Meaning"),
                             rows))
    out.append(rst_table("Illegal field values", ("Register", "Field", "Illegal"), illegal_rows()))
    return "\n".join(out)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
REGISTERS_BY_NAME = {r[0]: r for r in REGISTERS}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rst", action="store_true", help="print specification tables")
    parser.add_argument("--check", action="store_true", help="compare with files on disk")
    args = parser.parse_args()

    check_map()
    if args.rst:
        print(rst_tables())
        return 0

    root = pathlib.Path(__file__).resolve().parent.parent
    outputs = {
        root / "include" / "cdm_regs.h": c_header(),
        root / "dv" / "tb" / "cdm_regs_pkg.sv": sv_package(),
    }
    stale = []
    for path, text in outputs.items():
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(str(path.relative_to(root)))
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    if stale:
        print("out of date: " + ", ".join(stale), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
