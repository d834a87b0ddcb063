# Chertsey-DEMOD

Chertsey-DEMOD is a DVB-T-class COFDM demodulator channel in SystemVerilog. It
takes 12-bit real IF samples at 256/7 MHz and delivers 188-byte
transport packets on AXI4-Stream, with APB4 registers, in one clock domain at
2304/7 MHz (329.14 MHz). The top module is `cdm_demod`.

```
            +---------------------------- inner receiver ----------------------------+
 i_adc  --> | cdm_fe --> cdm_acq                                                      |
            |   |  ^       | timing, offsets                                          |
 o_agc  <-- |   |  |       v                                                          |
            |   +-----> cdm_trk --> cdm_fft --> cdm_trk --> cdm_chest --> cdm_eqm ----+--+
            |      NCO   window      2K/8K      rotator     time/freq     one-tap    |  |
            +-------------------------------------------------------------------------+  |
            +---------------------------- outer receiver ----------------------------+  |
 o_ts   <-- | cdm_outer <-- cdm_vit <-- cdm_sdm <-------------------------------------+--+
            | RS, Forney,   Viterbi     deinterleave, soft metrics, depuncture       |
            | FIFO                                                                   |
            +-------------------------------------------------------------------------+
 APB    <-> cdm_ctrl: registers, pilot position lists, table banks, lock state machine, IRQ
            cdm_tps: TPS cells from cdm_eqm, frame sync and bits to cdm_ctrl, frame reference
```

## Features

- Front end with DC removal, fs/4 mix, half-band decimation, 8-tap cubic Farrow
  resampler for 5, 6, 7 and 8 MHz with ±100 ppm trim, channel filter, in-band
  gain, NCO shifter and tuner AGC whose words fall between FFT windows, both
  gains held after the estimate fill inside a programmable band, with each
  later step carried in the symbol descriptor, and each rounding and
  saturation in a register stage of its own.
- Cyclic-prefix acquisition of mode, guard, coarse timing (leading edge of the
  plateau, searched circularly) and fractional offset, and an integer offset
  search over ±8 spacings in sub-bands.
- Memory-based 2K/8K radix-4/2 FFT with block floating point, double-buffered
  input, continual-pilot pre-pass, overrun handling, and an impulse-response
  memory whose inverse transform of 1024 or 4096 points runs between symbol
  transforms.
- Tracking with the window generator, accumulated common phase correction and
  three PI loops with lock detectors that hold lock on a long filter: carrier
  from the continual pilots, sampling from the upper and lower pilot halves,
  and timing from the impulse-response profile read in the frame of the window
  that produced it over a range anchored on the earliest held path, with a
  window jump when the paths leave the guard. Timing lock from the estimate
  fill on means that every path of the latest profile lies inside the guard
  span, and its fall lowers o_lock without restarting the estimator or the
  outer decoder. The timing error and the reported extent come from a window
  extent that widens at once and narrows only when it must or after a
  programmable number of profiles, with an extent level that follows a
  rising profile peak. A check that chooses the reading of the profile
  period by the correlator's centroid, held in the frame of the latest
  profile, is on from acquisition, and after each of its moves the carrier
  and sampling loops re-acquire on their acquisition gains unless the fit
  holds. The common phase is split into a smooth phase and a bend that the
  estimator takes out of its pilots. A Doppler readout from the coherence of
  the continual pilots takes out every gain step that the descriptor gives.
- Channel estimator with four-symbol scattered-pilot phase detection held
  through a programmable run of disagreeing symbols and moved in place when
  the run follows one new phase, linear time
  interpolation of pilots brought to the gain of the output symbol, and a
  programmable frequency
  interpolator whose set and centre follow the measured channel extent,
  widened at once, narrowed only after 64 symbols in a row, and taken at once
  after a move of the reading.
- One-tap equalizer with CSI, per-symbol and averaged MER in 1/256 dB,
  per-carrier MER and noise variance, each corrected for the estimate noise
  of the active interpolator set and for decision bias, and a 4096-word
  capture buffer for equalized cells, channel estimates or the impulse
  response.
- TPS decoder with differential decisions soft-combined over the TPS
  carriers, programmable frame sync, superframe sync and the 67 bits of every
  frame latched for firmware.
- Symbol and bit deinterleavers, recursive soft metrics, depuncturer for
  rates 1/2 to 7/8 and a 64-state Viterbi decoder with a re-encoder for the
  channel bit error count.
- Outer decoder with programmable sync search that keeps the byte phase, the
  packet counter and the Forney contents through missed sync bytes until a
  restart or a programmable run of packets, moves to another confirmed phase
  without losing sync, the fill or the Forney contents, and flags every
  codeword of a dead or slipped stream that the kept phase delivers, Forney deinterleaver, RS(204,188), descrambler and a 16-packet FIFO that
  drops whole packets.
- APB4 control unit with register map, pilot position lists, configuration
  bus to the table banks, lock state machine with relock (also from SYNC),
  entry into LOCKED only once the loops' re-acquisition has passed, and
  retune, statistics windows and interrupts. The register header for software is
  `include/cdm_regs.h`.

Every mode, guard, constellation, code rate and bandwidth delivers packets at
the top level, and the implementation MER, MER readout, sensitivity and
acquisition targets are met. With the MER sums kept per CSI class the MER
readout and the noise variance follow the true MER within 0.3 dB from 40 to
20 dB C/N on flat channels and through echoes. Both gains are held after the
estimate fill, which brings the 8K implementation MER back to 61.2 dB and a
static channel to no gain change after lock. Acquisition passes through 0 dB
echoes from 0.5 to 0.95 Ng in 2K and in 8K, with the reading of the profile
period by the correlator's centroid on from reset, and a start read on the
image of the profile period reaches 56 dB or more from lock, because the
loops re-acquire after the reading moves and LOCKED waits for them. Lock
holds through tuner drift, tuner phase noise of 2 Hz linewidth and ±100 ppm
with the tuner on its own oscillator. The tracking errors come from
accumulated pilot products, lock settings follow a Doppler class chosen by
firmware from the block's Doppler readout, which now reads within its limit
at 0, 45, 100 and 180 Hz in 2K and 45 Hz in 8K, and the profile read range is
anchored on the earliest path. The outer decoder keeps its phase through
missed sync bytes and moves to a new phase without losing sync, so a 0 dB
SFN path switched on or off, a 20 dB flat fade, a removed 2K symbol and two
Rayleigh paths at 100 Hz lose no packet beyond those removed, and it flags
every codeword of a dead or slipped stream, so no known case of data
corruption remains. Rayleigh fading at 30 Hz and 100 Hz in 2K, at 180 Hz in
2K, in every Doppler readout test and at 10 Hz in 8K flags no packet beyond
the limits and holds lock, and so do two of the three fading draws of the
fixed class at 28 Hz. Fading at 99 Hz in 2K and 45 Hz in 8K still flags more
packets than allowed, and draw 3 of the fixed class loses carrier lock. The
whole long tier ran on this tree, with 8 tests failing as listed in
`dv/known_failures.txt`. Every unit was laid out on RTL equal to this tree's
and signed off, and synthesis keeps 129.1 ps of the 200 ps aimed for layout.
See [doc/known_issues.rst](doc/known_issues.rst).

## Build and test

```
make lint          # Verilator -Wall and slang on rtl/cdm_demod.f
make test          # reference-model self-check, unit tests and the CI tier of top-level tests
make test-long     # the long tier of top-level tests (dv/long_tests.txt, outside CI)
make test-all      # both tiers
make elab          # no latch, loop, undriven or multiply driven net
make mutants       # one-line faults of dv/mutants/table.csv against their tests
make formal        # proofs under formal/
make coverage      # line, branch and cover-point coverage in Verilator, CI list
make coverage-full # the same over every test (outside CI)
make ci            # lint, test, elab, mutants, formal and coverage, as CI runs them
make synth         # synthesis of the full design (outside CI)
make pnr           # layout of one unit, UNIT=cdm_vit for example (outside CI)
make pnr-report    # layout figures of every laid-out unit (outside CI)
make netlist-reset # synthesized netlist from unknown state through reset, two cases (outside CI)
make netlist-top   # top_2k_qpsk on the synthesized netlist (outside CI)
```

Every top-level test shares one simulator build and is chosen by
`+test=<name>` (`make test TESTS=<part of a name>`, which takes matching
tests of both tiers). Tests listed in `dv/known_failures.txt` run but do not
fail `make test`. CI runs `bash .ci/run`, which installs the Python packages
of `dv/model/requirements.txt` into a private environment and calls
`make ci`, one step at a time with the time of each.

The top-level tests are split into two tiers so that CI fits half an hour
on eight cores and 100 minutes on two. CI runs the unit tests and these top-level tests: tb_bad_tables,
tb_channel, tb_checkers, tx_model_loopback, top_2k_qpsk_echo,
top_2k_reset_apb, top_2k_acq_m84, top_2k_guard_1_16, top_8k_guard_1_32,
top_2k_7mhz, top_2k_16qam_2_3, top_2k_64qam_7_8, top_2k_tps_acq,
top_2k_mer_qpsk, top_2k_mer, top_2k_true_mer, top_2k_true_mer_16qam,
top_2k_true_mer_qpsk, top_2k_capture, top_2k_fifo_overflow, top_2k_stats and
top_2k_cover_carrier. Every other top-level test is in the long tier, listed
with its reason in `dv/long_tests.txt`. The long tier now holds 132 tests, and
its whole run on this tree took 84 minutes with seven jobs on eight cores
shared with a CI run and the layouts. Every test that expects lock runs on
for the invariant's period count plus four symbols after each rise of o_lock
(testbench datasheet, section 4.8). A change under `rtl/`, `dv/tb`, `dv/top` or `dv/model`
passes `make test-long` as well as CI before it lands (verification plan,
section 2.1).

The team's simulator, synthesis, router and equivalence tools are described
in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it and the test inside it.
Targets are the specification's limits. The long-tier figures come from one
run of `make test-long` on the RTL and top-level testbench of this tree, and the CI
figures from a clean-clone run of `bash .ci/run` on this tree (known issues, section 1.4).
Unit-test rows marked with an asterisk keep the figures of their last
reading, and their tests passed again on this tree.

| Figure | Measured | Limit | Target (test) |
|---|---|---|---|
| Unit and top-level tests on this tree | make test-long ran all 132 long-tier tests (140 runs with seeds and random starts): 132 passed and 8 failed; 7 of the failures were listed in `dv/known_failures.txt` before the run, and the new fading draw top_2k_rayleigh_28_fixed@seed3 fails (design review Y28); six tests listed before the run pass now (top_2k_doppler_180, top_2k_doppler_readout_100, top_2k_doppler_readout_180, top_8k_doppler_readout, top_2k_rayleigh_28_fixed@seed7, top_2k_64qam_echo_floor); the CI tier (test-model 32, the unit tests and 23 top-level tests, 89 runs) passed in a clean-clone `bash .ci/run` of this tree held to two cores | every test passes | `make test`, `make test-long` |
| 2K at every guard, 8K at every guard, 16-QAM and 64-QAM at rates 2/3 to 7/8, 5, 6 and 7 MHz, random configurations on 4 seeds | every packet correct and in order, none flagged | every packet correct | `make test` (top_2k_guard_1_16, top_8k_guard_1_32, top_2k_16qam_2_3, top_2k_64qam_7_8, top_2k_7mhz), `make test-long` (the other top_2k_guard_*, top_8k_guard_*, top_2k_16qam_*, top_2k_64qam_*, top_2k_5mhz, _6mhz, top_random) |
| Hard and soft reset in mid-traffic, from a random start state, and an APB access in the first cycle after each reset | re-lock, packets correct | every packet correct or flagged | `make test` (top_2k_reset_apb), `make test-long` (top_2k_hard_reset, top_2k_soft_reset) |
| Sink stalls overflowing the packet FIFO | whole packets dropped and counted by DROP_COUNT, the rest delivered correct | whole packets dropped and counted | `make test` (top_2k_fifo_overflow) |
| 6 dB level step in mid-symbol while locked, gains held after the estimate fill | 79 packets, none wrong, missing or flagged, MER within 0.3 dB of its level before each step, in a copy of this tree with a per-symbol monitor added (24 of 79 flagged before the symbol after a tuner change was decoded) | every packet correct or flagged, MER back within 8 symbols | `make test-long` (top_2k_agc_step) |
| First correct packet after reset, 2K QPSK 1/2, +8.4, −8.4, +0.5 and −7.5 spacings, ±50 ppm, guards 1/4 and 1/32, lock waiting for all three loops | 48.2 to 49.4 symbols in the long tier; top_2k_acq_m84 passes in CI | 140 symbols | `make test` (top_2k_acq_m84), `make test-long` (the other top_2k_acq_*) |
| First correct packet through a 0 dB static echo, 2K 64-QAM 2/3 guard 1/4 at 30 dB C/N (0.5 to 0.95 Ng and 460 samples), 8K 16-QAM (0.5 to 0.95 Ng), and noiseless starts that read the echo as a post-echo or on the image of the profile period (2K at 460.8 samples, 8K at 0.9 Ng) | 2K: lock and packets correct from 0.5 to 0.95 Ng, 460 samples passes in CI, the start at 460.8 samples gives its first correct packet at symbol 55.2 and locks at 60.6 (none within 140 symbols with the check off); 8K: lock held in every case; all with the reading check on at reset | 140 symbols, lock held | `make test` (top_2k_acq_echo_460), `make test-long` (top_2k_acq_echo_*, top_8k_acq_echo_*) |
| Implementation MER from lock after a start read on the image of the profile period, noiseless 64-QAM, 0 dB echo at 0.9 Ng | 2K: worst symbol from lock 57.53 dB (echo phase −0.0132 rad, lock at symbol 80.6) and 59.86 dB (0.67 rad), 56.00 dB from a start read right; 8K: 58.03 dB (lock at symbol 77.3); every packet after lock correct | 45 dB from lock on | `make test-long` (top_2k_image_lock_mer, top_2k_image_lock_mer_b, top_2k_lock_mer_start_246, top_8k_image_lock_mer) |
| Lock invariant in every top-level test | no violation in any run | no residual above 0.025 spacings or 48.8 ppm (guard 1/4, reset thresholds) for more than N symbol periods while o_lock is high (20 at the reset settings, interface specification section 8.6) | `make test`, `make test-long` (every top-level test, tb_lock_invariant, tb_lock_invariant_det) |
| Hold after lock, N + 4 symbol periods after each rise of o_lock (24 at reset) | every CI top-level test that locks held lock through each hold, with the stream at the multiplex's packet rate from its first packet, and so did every long-tier test that passed; the falls inside a hold are those of the failing tests (known issues, section 1.2) | no fall without a cause the test applies, every packet checked | `make test` (the CI top-level tests, run with `TESTS`) |
| Implementation MER, 64-QAM, 0 dB echo at 0.9 Ng, noiseless | 61.20 dB (8K, 61.24 dB before the estimator turned its pilots by the bend of the common phase, 54.7 dB before the gains were held after fill, 61.5 dB before the tuner word was confined to the guard), 60.91 dB (2K) | 45 dB | `make test-long` (top_8k_64qam_echo, top_2k_64qam_echo) |
| Error at the unit boundaries, noiseless 64-QAM | 2K flat: ADC −66.3 dB, front end −69.7 dB, FFT −71.6 dB; 2K echo: ADC −63.4 dB, front end −65.6 dB, FFT −68.6 dB; 8K with the gains held after fill: ADC −63.1 dB, front end −67.0 dB, FFT −67.7 dB, channel estimate −59.4 dB (−50.5 dB before the hold), equalizer −79.5 dB, equalized MER 61.2 dB; channel estimate −61.8 dB (2K flat) and −58.9 dB (2K echo held) | budget lines of the architecture | `make test-long` (top_2k_budget_flat, top_2k_budget_echo, top_2k_budget_held, top_8k_budget_held) |
| MER readout against the reference model on the same symbols, 20 to 40 dB C/N | 64-QAM 2K −0.01, −0.04, 0.00, +0.01 and −0.07 dB; 8K −0.03 to 0.00 dB; 16-QAM 0.00 dB at 30 dB; QPSK within 0.3 dB at 25 dB | 0.3 dB | `make test` (top_2k_mer, top_2k_mer_qpsk), `make test-long` (top_8k_mer, top_2k_mer_16qam) |
| MER readout against the true MER of the received signal, 40 to 20 dB C/N, with the sums kept per CSI class | flat 64-QAM 2K and 8K within 0.06 dB; 16-QAM and QPSK within 0.3 dB; through the 0 dB echo at 0.9 Ng −0.20 to −0.06 dB (2K) and −0.06 to +0.03 dB (8K); through a 6 dB echo at 0.3 Ng within 0.3 dB at 20, 25 and 30 dB | 0.3 dB | `make test` (top_2k_true_mer, top_2k_true_mer_16qam, top_2k_true_mer_qpsk), `make test-long` (top_2k_true_mer_echo, top_8k_true_mer_echo, top_2k_true_mer_echo6) |
| Noise variance against the channel's noise, 40 to 20 dB C/N | within 0.3 dB at every point of the same tests, within 0.06 dB through the 8K echo | 0.3 dB | same tests |
| Per-carrier MER over 256 symbols against the true per-carrier MER, 64-QAM | mean −0.02 dB at 35 dB and −0.07 dB at 20 dB C/N, scattered-pilot carriers within 0.01 dB of the rest | 0.3 dB, no comb | `make test-long` (top_2k_true_carrier_mer) |
| Impulse-response requests that find the memory busy | 0 through lock, soft reset and relock at the tightest rate; 1 for an injected request | counted | `make test-long` (top_8k_ir_drops), `make test` (fft_ir) |
| Channel estimate error over the cell noise, 2K AWGN 30 dB C/N, Nu/32 set | −10.26 dB against −10.22 dB in the reference model | 0.5 dB from the model | `make test-long` (top_2k_chest_noise) |
| C/N at a post-Viterbi BER of 2·10^-4, 2K 64-QAM 2/3 guard 1/4, against the reference model on the same capture | 17.043 dB against 17.056 dB, −0.013 dB (five points from 16.2 to 17.8 dB, 290,304 bits each) | 0.3 dB | `make test-long` (top_2k_sensitivity) |
| Per-carrier MER in flat AWGN, 5 MHz with ADC offset | no comb at the scattered-pilot carriers | no comb | `make test-long` (top_5mhz_carrier_mer) |
| TPS bits read by firmware, 2K and 8K, and 8K through a 0 dB echo at 0.9 Ng | every bit right across a superframe boundary | no wrong bit | `make test-long` (top_2k_tps, top_8k_tps, top_8k_tps_echo) |
| First packet with constellation and rate taken from TPS | passes | reported, no target | `make test` (top_2k_tps_acq) |
| Retune from 2K QPSK to 8K 16-QAM, and a mode change in auto mode | relock on the new multiplex, packet in flight completed | every packet correct or flagged | `make test-long` (top_2k_retune, top_2k_auto_mode) |
| Lock waiting for the three loops and TPS frame sync, then a carrier step | LOOP, SYNC, LOCKED in order, relock from LOOP without a restart | every packet correct | `make test-long` (top_2k_lock_wait) |
| Loop dropout late in SYNC | LOOP entered 57 windows into SYNC, relocked 29.0 symbols later with no restart | no restart | `make test-long` (top_2k_relock_timeout) |
| Carrier step of 0.035 spacings in 8K guard 1/32 | o_lock falls 11.6 symbol periods after the step, relock without a restart | within 19.1 periods | `make test-long` (top_8k_carrier_step) |
| Carrier ramp of 0.0025 spacings a symbol (tuner drift) | lock at symbol 61 held to the end, 67 packets correct | lock held | `make test-long` (top_2k_drift) |
| Phase noise, Lorentzian 2 Hz linewidth, 30 dB C/N | 2K 64-QAM 2/3: first correct packet at 29.2 symbols, lock at 59.2 held 300 symbols, 1224 packets correct; 8K 16-QAM: lock at 56.4 held 60 symbols | lock held, every packet correct | `make test-long` (top_2k_lorentz_2hz, top_8k_lorentz_2hz) |
| Rayleigh paths at 30 Hz (2K 64-QAM 2/3, reset settings), 28 Hz in the fixed class (2K 16-QAM 2/3, three fading draws) and 10 Hz (8K 64-QAM, reset settings) | 30 Hz: lock held 300.1 symbols, 1,223 packets with none flagged; 28 Hz: draws 1 and 7 hold lock 300.1 symbols with 776 and 817 packets and none flagged, draw 3 loses carrier lock 9.95 symbols after first lock on the carrier ramp learned in acquisition (failing, design review Y28); 10 Hz: lock held 150.0 symbols, 2,713 packets with none flagged; no decoded bit wrong in the locked periods that pass | held 300 and 150 symbols, flagged at most 1 % (16-QAM) and 2 % (64-QAM), decoded bit errors at most twice the model's plus 10^-5 | `make test-long` (top_2k_rayleigh_30_hold, top_2k_rayleigh_28_fixed, top_8k_rayleigh_10_hold) |
| Doppler readout, two Rayleigh paths, and a static channel at 15 dB C/N | 2K: 0 Hz at every reading for 0 Hz; 50.5, 50.5, 45.9 and 36.8 Hz for 45 Hz; 93.2 to 100.8 Hz for 100 Hz; 176.7 to 183.2 Hz for 180 Hz; 8K: 42.8 to 45.0 Hz for 45 Hz; o_lock held through every hold, none of 676, 676 and 642 packets of the 2K locked periods flagged and 12 of 2,702 in 8K; the static channel reads 0, 0, 6.5 and 0 Hz, below the moderate class, with none of 687 packets flagged; the four readings of each test lie in three blocks of the average over 513 symbols | within 20 % or 10 Hz; below the moderate class; flagged at most 1 % (2 % at 180 Hz) | `make test-long` (top_2k_doppler_readout_*, top_8k_doppler_readout, top_2k_doppler_static) |
| Rayleigh paths at 100 Hz, 99 Hz and 180 Hz (2K) and 45 Hz (8K), moderate Doppler class from the set-up | 100 Hz (16-QAM 1/2): lock held 300.1 symbols, 604 packets with none flagged; 99 Hz (64-QAM 2/3, extent level 2/256): lock held 300.1 symbols, but 27 of 1,112 packets of the locked period flagged (2.43 %, the model 19) with 5,917 decoded bits wrong against the model's 5,267 (failing, design review Y19); 180 Hz (QPSK): lock held 300.1 symbols from symbol 102.3, none of 279 packets flagged; 8K 45 Hz: lock held 150.0 symbols, 14 of 1,114 packets flagged and 895 bits wrong where the model has 0 and 2 (failing); no packet wrong | held 300, 300 and 150 symbols, at most 1 % and 2 % flagged, decoded bit errors at most twice the model's plus 10^-5 | `make test-long` (top_2k_rayleigh_100, top_2k_rayleigh_99_moderate, top_2k_doppler_180, top_8k_doppler_45) |
| Carrier step of twice the invariant threshold under the moderate class | o_lock falls 27.5 symbol periods after the step | within N = 79 periods | `make test-long` (top_2k_detector_moderate) |
| Two Rayleigh paths 0.8 Ng apart at 20 Hz with the read range anchored on the first path, 2K 16-QAM guard 1/4 | lock held 300.1 symbols from symbol 62.3, 606 packets, none flagged | held 300 symbols | `make test-long` (top_2k_sfn_first_fade) |
| 0 dB SFN path switched on at 0.9 Ng or at Ng while locked, switched off, a 6 dB pre-echo and a weak echo inside the guard | no packet missing in any of them; o_lock low 4.09 to 4.10 symbols after a switch-on (2K and 8K), rising within the bound of the interface specification (section 8.4), and not at all after the switch-off, the pre-echo and the weak echo; the pilot phase never lost; flagged packets within 12 symbols of the switch at 0.9 Ng (29 in 2K, 86 in 8K) but also later after the switch-off (6, codewords wholly before the switch, design review Y13) and at Ng (73 of 129 in 2K, 139 of 314 in 8K, where the model on an earlier capture flags 126 of 126 and 142 of 185 because the echo nulls every fourth carrier, design review Y12); the switch-on at 0.9 Ng, the pre-echo and the weak echo pass | o_lock low only while a path lies outside the guard span and at most 8 symbols, no packet missing, flagged packets within 12 symbols, pilot phase kept | `make test-long` (top_2k_sfn_on, top_8k_sfn_on, top_2k_sfn_off, top_2k_echo_ng_on, top_8k_echo_ng_on, top_2k_pre_echo_on, top_2k_weak_echo_on) |
| One symbol removed from the ADC stream while locked, and a 20 dB flat fade of 10 symbols at 30 dB C/N | the pilot phase moves in place and is never lost, o_lock low 6.00 symbols; 2K QPSK 1/2: 1 packet missing of the 12 the removed symbol carries (limit 2), every codeword from packet 0 + 17 of the new phase on correct, 20 codewords not correct past the removed symbol's (the test's own count, 23), no outer restart; 8K 64-QAM 7/8: 20 packets missing (limit 21), all carried by the removed symbol, none delivered unflagged and wrong, bits right again 12.00 symbols after the removal, but 4 codewords from packet 0 + 17 on not correct and 157 past the removed symbol's against 23 (failing, design review Y14, Y31); flat fade: no packet missing, no restart | new phase within the bound of the outer decoder datasheet, only the removed symbol's packets missing, every packet correct or flagged; no packet missing | `make test-long` (top_2k_symbol_removed, top_8k_symbol_removed, top_2k_flat_fade) |
| First path switched on after lock 250, 461 and 512 samples ahead of another at −6, 0 and +6 dB, and three equal paths at 0, 250 and 500 samples, with the reading check turned on | one anchor move in each, within the wait after the last window jump; all ten pass, judged from the end of the wait, with the extent within 1 sample of the true spread (251, 462, 513 and 501 samples), every window fitting and o_lock high | move within 2^(n+1) + 2 symbols of the last jump, then extent within 8 samples of the spread, every window fits, packets correct | `make test-long` (top_2k_reading_*) |
| 8K guard 1/32 at ±100 ppm, IF tied to the ADC clock and on the tuner's own oscillator | lock at symbol 56, held, every packet correct | locks and holds | `make test-long` (top_8k_ppm_p100, top_8k_ppm_m100, top_8k_tuner_p100, top_8k_tuner_m100) |
| Fade of 34 symbols without a flush, loss of signal with restart (2K QPSK 1/2 and 2K 64-QAM 7/8 guard 1/32) | fade: relock 28 symbols after the signal returns, no restart; loss of signal: every packet correct or flagged, none unflagged and wrong, relock after the restart (the 64-QAM case relocks only after the TO_LOOP restart, 248 symbols after the signal returns) | every packet correct or flagged | `make test-long` (top_2k_fade, top_2k_signal_loss, top_2k_signal_loss_64qam) |
| Phase noise of 20 Hz linewidth, Doppler at the slanted grid's bound | no lock, no hang, no packet wrong | reported only | `make test-long` (top_2k_phase_noise, top_2k_rayleigh_nyquist) |
| Statistics windows against the re-encoded pairs and reedsolo | channel bit errors and RS counts exact in six windows, in the simulator and in Verilator | exact | `make test`, `make coverage` (top_2k_stats) |
| Netlist from unknown state through reset, with a 2K OFDM signal on the AGC target and 6 dB below it | every control output, the tuner word and every register read known in both cases, lock state past AGC, tuner word 0x800 to 0x859 in the second case, no error | known outputs | `make netlist-reset` (outside CI) |
| Tracking loops against an independent model | words within 2 LSB | exact to 2 LSB | `make test` (trk_loops, trk_loops_8k, trk_timing) |
| Impulse-response read-back against numpy's inverse FFT* | 63.9 dB (2K), 57.9 dB (8K) | 50 dB | `make test` (fft_ir) |
| Channel estimate centred on the measured extent, 0 dB echo at 0.9 Ng | −66.7 dB | −50 dB | `make test` (chest_extent) |
| FFT SQNR on fully loaded symbols* | 71.7 dB (2K), 71.1 dB (8K) | at least 60 dB | `make test` (fft_symbols) |
| 8K guard 1/32 at ±100 ppm through front end, acquisition and window generator* | no sample lost, closest baseband spacing 32 clocks | no loss, 32 clocks | `make test` (inner_ppm) |
| Front-end noise, half-band mirror, Farrow image, channel filter flatness* | −69.0 dB, −80.2 dB, −71.8 dBc, 0.021 dB | −60 dB, −70 dB, −60 dBc, 0.05 dB | `make test` (fe_chain) |
| NCO spurious-free range* | 113.4 dB | 80 dB | `make test` (fe_nco) |
| Coarse timing error, 2K, every guard and 0 dB echoes* | at most 0.024 Nu | Nu/24 (0.042 Nu) | `make test` (acq_timing) |
| Channel estimate error, static echoes to 0.9 Ng | −69.3 dB (2K), −68.7 dB (8K) | −50 dB interpolation, −60 dB storage | `make test` (chest_echo) |
| Equalizer arithmetic, per-symbol MER against a NumPy model | −81.8 dB, within 0.07 dB at 20 to 40 dB | −60 dB, 0.3 dB | `make test` (eqm_arith, eqm_mer) |
| Viterbi throughput* | 4.000 clocks per trellis step | 4 clocks | `make test` (vit_stream) |
| RS(204,188) against reedsolo* | 366 codewords, 0 mismatches | exact | `make test` (rs_decoder) |
| Line and branch coverage in Verilator, the unit tests, top_2k_qpsk_echo and top_2k_stats (the CI list) | 98.8 % lines (9,480 of 9,595), 96.9 % branches (4,327 of 4,467) after the waivers, 54 tests passed, 99 of 412 cover bins hit | 90% | `make coverage` |
| Coverage of every test | not complete: 43 of 130 tests on an earlier tree, 98.9% lines, 97.4% branches, 67 of 370 bins | 90%, every bin hit or listed | `make coverage-full` (outside CI) |
| Proofs: FIFO, packet FIFO, APB slave, FFT input buffers, deinterleaver buffer, lock state machine | all pass, unbounded, on this tree | every property | `make formal` |
| Mutants | 121 rows on this tree in a clean-clone `bash .ci/run` held to two cores: 96 killed, 23 proved equivalent, 2 waived (27 and 118); rows 116 to 127 were drawn over the lines changed by this work and committed before they ran, and row 38 is now proved (verification plan, section 6) | at most 2 waived | `make mutants` |
| CI in a clean clone with an empty HOME | passed on this tree held to two cores in 81.3 minutes (lint 0.2, test 20.2, elab 0.0, mutants 26.1, formal 1.2, coverage 33.3), on a machine running the long tier and layouts on its other cores; not run on eight cores on this tree (known issues, section 1.3) | 30 min on 8 cores, 100 min on 2 (80 aimed) | `bash .ci/run` |
| Synthesis at 329.14 MHz, slow corner, ideal clocks | worst slack +129.1 ps on the remainder of the centroid quotient, eight endpoints within 200 ps (the quotient, the Doppler lag products and a CSI class gain, none in logic changed on this tree), 409,811 cells, 85,796 registers; the figure moves by tens of ps between runs (implementation datasheet, section 5.1) | no negative slack, 200 ps kept for layout | `make synth` |
| Layout of every unit from one configuration and SDC | all eleven units laid out on RTL equal to this tree's (cdm_trk, cdm_chest and cdm_acq on commit 8c754d5 of this tree, cdm_ctrl, cdm_outer and cdm_fe on earlier commits with the same unit sources, the other five on ca2945e): every net routed, no router DRC violation, worst setup slack +169.0 ps (cdm_trk, WC) and hold +8.6 ps (cdm_trk, BC), every routed netlist proved equal to its RTL (implementation datasheet, section 5.2) | every unit | `make pnr UNIT=<unit>`, `make pnr-report` |
| Top-level test on the synthesized netlist | not run on this tree; its last run did 500,000 clocks in 5,625 s, about 21 hours needed | one test passes | `make netlist-top` (outside CI) |

The layout figures of each unit, the commit it was laid out from and the
netlist runs are in the implementation datasheet, section 5.

## Documents

The specification starts at [doc/interface.rst](doc/interface.rst) (ports,
registers, resets, lock state machine) and
[doc/architecture.rst](doc/architecture.rst) (units, streams, rates,
memories, numeric budget). Each unit has a datasheet in `doc/units/`. The
design review, verification plan, testbench, formal proofs, coverage and
known issues are in `doc/`.
