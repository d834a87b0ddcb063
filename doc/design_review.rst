==================================
Chertsey-DEMOD Design Review
==================================

1. Findings
===========

The plan was reviewed before design work by reviewers who had no part in it.
Each finding below has the failing case they worked through, its severity,
the fix now in the design and the test that covers it. A finding whose test
does not exist yet says so, and stays listed in the known issues until it
does.

.. table:: Review findings

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   R1    Serious   2K guard 1/4, paths at apparent delays 40 and 501. A      The impulse response is read in the frame of the window   trk_timing (unit, the two paths with the
                   one-sample window move is cancelled by the rotator, the   that produced it (tap plus that symbol's W, modulo        window 50 samples early, then a moved path).
                   profile does not change, and the window runs away.        Nu/3).                                                    top_2k_r1 (top level, paths at 40 and 501
                                                                                                                                       samples): the window shift settles and
                                                                                                                                       stays.
   R2    Serious   2K guard 1/32. The estimator writes the next impulse-     Requests on every second symbol only, transformed after   fft_ir (2K and 8K at guard 1/32, three
                   response request into words that are still being          the next symbol transform, read back with zeros written   requests each, read-back against numpy's
                   transformed, and stale padding remains.                   behind during a carrier pass with no writes.              inverse FFT). The assertions
                                                                                                                                       a_request_when_free and a_no_write_in_use
                                                                                                                                       fired on two faults planted in a copy.
   R3    Serious   8K guard 1/4, 0 dB echo at 1843.2 samples. The pilot-     Acquisition takes the leading edge of the correlation     acq_timing and acq_mode (0 dB echo at the
                   grid profile aliases at Nu/3, and the correlator plateau  plateau. Tracking reads the profile only over Ng/2 ±      guard length). trk_timing (0 dB echoes at
                   lets coarse timing land anywhere in 1843 samples.         Nu/6 of the window frame.                                 0.9·Ng and Ng in 2K and 8K). chest_extent
                                                                                                                                       (centring on the measured extent).
                                                                                                                                       top_2k_64qam_echo and top_8k_64qam_echo
                                                                                                                                       measure the MER, top_2k_echo_guard the echo
                                                                                                                                       at Ng (known issues).
   R4    Serious   45 continual pilots in 2K, all on k ≡ 0 mod 12, give      Continual pilots fall 12/11/11/11 (2K) and 45/44/44/44    The table check of make test-model, with a
                   1545 and 1501 data cells instead of 1512, so every        (8K) on k ≡ 0, 3, 6, 9 mod 12, and TPS carriers are       deliberately bad set. The top-level erased-
                   symbol is erased.                                         never multiples of 3. The chapter's 177 for 2K is a       count check waits for a working chain.
                                                                             misprint.
   R5    Serious   A 5° phase hit on one symbol. Correcting by the           The rotator corrects by the accumulated phase c_s, and    trk_rot
                   increment moves the error to the next symbol. A window    the pre-pass bins are turned by the window ramp before
                   move puts a 2.6 rad slope into z_p.                       z_p is formed.
   R6    Serious   Outer sync locks three packets after a 0xB8, and up to    A confirmed 0xB8 starts a free-running packet counter.    outer_stream
                   seven packets leave wrongly descrambled. An               The descrambler restarts from the counter, sync bytes
                   uncorrectable packet carrying the 0xB8 stops the          leave as 0x47, and output begins with the first whole
                   restart.                                                  group after the Forney deinterleaver has filled.
   R7    Serious   8K guard 1/32 at +100 ppm. A unit scheduled at exactly    Units accept a sample every 16 clocks at the Farrow rate  inner_ppm (front end, acquisition and window
                   18 or 36 clocks drops samples, and the Farrow can give    and every 32 clocks at baseband.                          generator, 8K guard 1/32 at 8 MHz, ±100 ppm,
                   two outputs for one input.                                                                                          26 windows each) and fe_chain.
   R8    Medium    64-QAM at 20 dB C/N reads 20.36 dB with decided points.   Constant per-constellation correction of the dB values.   eqm_mer (unit, against a NumPy model at 20,
                                                                                                                                       30 and 40 dB). top_2k_mer, top_2k_mer_qpsk
                                                                                                                                       and top_2k_mer_16qam (top level, against the
                                                                                                                                       equalizer-boundary monitor). The 64-QAM
                                                                                                                                       point at 20 dB misses the 0.3 dB target
                                                                                                                                       (known issues).
   R9    Serious   Guard 1/4 with a 0 dB echo at Nu/4. \|H\|² is 4, 2, 0, 2  The pilot phase is decided and checked on power summed    chest_pilot_phase
                   on k mod 4 = 0 to 3, so a one-symbol power test picks     over four symbols, each hypothesis advancing one offset
                   the wrong phase on three symbols of four.                 per symbol.
   R10   Serious   8K guard 1/4 at 100 ppm. Edge pilots turn by up to 2.68   Coherent sums within at least 8 sub-bands, magnitudes     acq_int
                   rad between symbols and the coherent integer-search peak  added across sub-bands.
                   drops to 0.17.
   R11   Minor     The widened pre-pass needs 3,009 bins in 8K and 765 in    Budgets of 6,100 and 1,600 clocks.                        fft_symbols
                   2K.
   R12   Minor     Guard 1/32 is the worst case for rejecting 8K.            Acquisition budget stated at guard 1/32.                  top_2k_acq_p84, _m84, _p05 and _m75 (guards
                                                                                                                                       1/32 and 1/4, ±50 ppm, first packet time
                                                                                                                                       against 140 symbols).
   R13   Minor     Acquisition driven by TPS needs about 167 symbols.        The measurement programs constellation and code rate.     top_2k_tps_acq (constellation and rate from
                                                                                                                                       TPS, time to first packet reported).
   ====  ========  ========================================================  ========================================================  ============================================

2. Second Review
================

A second reading of the plan found the cases below. Each is entered with the
same columns.

.. table:: Second review findings

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   S1    Serious   2K 64-QAM rate 2/3. An inner relock drops 34 symbols      A symbol lost anywhere sets seq_break on the next         outer_stream (126-packet gap). The path
                   (126 packets) without a flush. Sync bytes still recur,    symbol's descriptor. The Viterbi decoder passes it on as  through the demapper and decoder is covered
                   the packet counter is off by 6, and every packet leaves   a restart bit, and the outer decoder restarts sync,       by sdm_stream and vit_stream. top_2k_fade
                   wrongly descrambled and unflagged.                        packet counter and Forney fill on it.                     (34 symbols lost without a flush, relock,
                                                                                                                                       every unflagged packet correct).
   S2    Serious   2K guard 1/4, 0 dB echo at 461 samples. The hypothesis    The leading edge is the upward threshold crossing that    acq_timing
                   counter wraps inside the plateau, so the first position   begins the plateau holding the peak, searched circularly
                   above threshold is the wrap point and the window is 200   over the period.
                   samples late.
   S3    Serious   Per-carrier MER over 256 symbols. Scattered-pilot         Each carrier is normalized by its own count of data       eqm_mer (unit, scattered-pilot normalization
                   carriers hold data in 192 symbols only, so they read      cells, and carriers without data cells are marked not     and not-measured carriers).
                   1.25 dB high, and continual pilots read perfect.          measured (architecture, section 4.5).                     top_5mhz_carrier_mer (top level, no comb on
                                                                                                                                       the scattered-pilot carriers).
   S4    Serious   The window ramp over the unsigned carrier index leaves a  Both ramps use the signed index k − (K−1)/2.              trk_rot
                   common phase of 2π·852/2048 after a one-sample move,
                   which the carrier loop takes as a frequency error.
   S5    Serious   5 MHz channel. ADC DC moves to −64/7 MHz, the half-band   DC is removed from the ADC samples before the fs/4 mix.   fe_chain. top_5mhz_carrier_mer (carrier +819
                   passes it at −6 dB, and the Farrow output rate of 80/7                                                              against its neighbours at 5 MHz with an ADC
                   MHz aliases it to +2.29 MHz, inside the band.                                                                       DC offset).
   ====  ========  ========================================================  ========================================================  ============================================

3. Review of the Later Work
===========================

The tracking loops, the impulse-response path, the TPS decoder, the
measurement functions and the new lock conditions were reviewed from the
specification by a reviewer who had no part in them. The cases below were
shown. The reviewer found no fault in the frame reference across sequence
breaks and the 8-bit sequence wrap, the impulse-response schedule at guard
1/32 with FFT overruns, the statistics window edges, the per-carrier MER cell
counts, or a retune during a capture.

.. table:: Findings on the later work

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   T1    Serious   2K guard 1/4. Acquisition leaves the first path about 55  The first timing error after acquisition moves the        trk_timing (unit). The acquisition tests
                   samples into the window and the timing loop must move it  window at once, by up to Ng/2, and profiles made before   (top_2k_acq_*) run with the reset loop_wait
                   about 201 samples. At a step limit of 4 samples per       that move are dropped (tracking datasheet, section 7.1).  7 and the lock invariant checker.
                   profile and one profile every second symbol, the timing   LOCK_CFG.loop_wait now resets to 7, so the reset
                   lock sets only near symbol 134, so o_lock is high with a  configuration waits for all three loops.
                   200-sample timing error while LOCK_CFG.loop_wait is 0,
                   and acquisition takes about 163 symbols while it is 7.
   T2    Medium    A carrier step of 0.05 spacings while locked. The lock    Lock clears at the first filtered update above the        trk_lock (unit). top_2k_lock_wait (o_lock
                   detector clears lock only after lock_count (8) updates    threshold, and lock_count is only the count to gain       fell 1.48 symbols after a 0.04-spacing
                   above the threshold, so o_lock stays high for 7 symbols   lock (tracking datasheet, section 7.2).                   step).
                   above the threshold, and about 16 for the timing loop.
   T3    Medium    64-QAM at 40 dB C/N. The fixed-point noise reads the MER  MER_CFG.decision_corr (reset 1) removes the decision      eqm_mer (unit). top_2k_mer, top_8k_mer,
                   about 0.16 dB low, and the constant correction of -0.19   bias with a constant table per constellation indexed by   top_2k_mer_16qam and top_2k_mer_qpsk
                   dB brings the error to -0.35 dB. At 20 dB the readout is  the raw MER, and the recommended MER_CORR values are 0    against the reference model.
                   0.84 dB high at the top level.                            (equalizer datasheet, section 6.4).
   T4    Medium    2K guard 1/4, 0 dB echo at Ng, ACQ_CFG.acq_edge_frac      The bound is stated: the edge fraction must be at least   ctrl_regs (unit, PSLVERR on 0 to 170).
                   0x80. The window is placed 128 samples early, the echo    171 (0xAB) for echoes up to the guard length
                   aliases to -42.7 samples in the profile range, and the    (acquisition datasheet). Writes below 171 are illegal
                   timing loop settles with the echo 341 samples past the    and answer PSLVERR.
                   guard.
   T5    Minor     TIM_GAIN with a proportional shift of 0 (gain 1). The     The stable range is stated in the tracking datasheet,     ctrl_regs (unit, PSLVERR on a shift of 0).
                   one-profile delay makes the window swing by 8 samples     section 7.1. A shift of 0 is illegal and answers
                   and never lock.                                           PSLVERR.
   T6    Minor     A level drop of 14 dB between two profiles leaves no tap  Stated: such a profile gives neither an error nor an      None.
                   above the level, so the extent is undefined.              extent (tracking datasheet, section 6.3).
   T7    Minor     A capture polled by bus reads during its fill takes       The bound is stated as 4,098 clocks plus one for every    eqm_mer (unit, every capture timed).
                   longer than the 4,096 clocks stated, because bus reads    bus read during the fill (equalizer datasheet).
                   go first.
   T8    Minor     A TPS payload that repeats the sync word in the same      Not changed. The TPS unit accepts the word or its         None.
                   place in every frame can give frame sync 24 symbols off,  inverse in every frame. Listed in the known issues.
                   which is 0 modulo 4, so no phase mismatch is reported.
   ====  ========  ========================================================  ========================================================  ============================================

4. Findings of the Integration
==============================

The lock invariant, the reset of ``LOCK_CFG.loop_wait`` to all three loops,
the relock timing, the restarts from the correlator, the front-end gain
changes and the MER bias table were merged together, and make test was run
on the result in a clean clone. The findings below came from those runs and
from reading the changed lock state machine and tuner AGC. The other changed
modules were not read in full by anyone but their designers.

.. table:: Findings of the integration

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   U1    Serious   Reset registers, two Rayleigh paths at 100 Hz, and phase  Not fixed in the design. Lock is withheld because the     top_2k_rayleigh_100 (known failure),
                   noise of 20 Hz linewidth. With the loops awaited, lock    carrier word follows the channel phase and the timing     top_2k_phase_noise (lock reported only).
                   never comes. The carrier loop follows the common phase    detector follows a faded path. An averaged power
                   of the channel and its word swings by up to 0.044         profile for the extent, or a slower carrier loop with a
                   spacings under the phase noise, and the timing detector   wider invariant window, would be needed (known issues).
                   follows the extent of whichever path is not faded.
   U2    Medium    A carrier ramp of 0.0025 spacings a symbol. The PI        Not fixed. The tracking datasheet gives the relation      top_2k_drift (known failure).
                   carrier loop lags a ramp by about r·2^ki, so the lock     (lock holds below 32 NCO LSB a symbol at the tracking
                   detector never sets above 32 NCO LSB a symbol and         gains). No drift rate is specified for lock.
                   toggles between 32 and 128.
   U3    Medium    Retune and mode change. The flush returned the tuner      A separate AGC restart from the control unit. A retune    top_2k_retune, top_2k_auto_mode.
                   gain to its initial value, so acquisition passed          or a mode change keeps the tuner gain and enters
                   through AGC.                                              CP_SEARCH (interface specification, section 8.3).
   U4    Medium    Noiseless 64-QAM through the echo of the implementation   The tuner AGC stops integrating errors inside its lock    top_2k_budget_*, top_8k_budget_held,
                   MER target. The tuner word and the in-band gain stepped   band once locked, the in-band gain measures long blocks   top_2k_64qam_echo, top_8k_64qam_echo.
                   inside FFT windows and the ADC clipped at 12 dB below     after settling and applies its steps only in the guard
                   full scale, which set the MER near 40 dB.                 after a window, and AGC_CFG.agc_target resets to 0xE0.
   U5    Minor     Reset from unknown state. The transport-stream data and   The stream outputs are held at 0 while the packet FIFO    reset_unknown (unit), make netlist-reset.
                   sideband came from unreset FIFO words, and the tuner      is empty, and the tuner word resets to its constant.
                   word took an unreset register value in the first clock.
   U6    Minor     top_2k_stats in Verilator. STAT_BER_ERRORS differed from  No fault in the design, which counts the same in both     top_2k_stats, in make test and make coverage.
                   the re-encoded pairs by up to 75 a window while the RS    simulators. The testbench wrote the soft values of the
                   counts matched. Verilator 5.052 formats a signed member   depunctured pairs straight from the struct port, and
                   of a packed struct, read straight from a port, with the   now copies them into variables of their own type first.
                   bits of the member above it when its sign bit is 0, so    No race or unset register was involved.
                   every soft Y of 0 in the pair file read as soft X times
                   32 and its hard decision as 1.
   U7    Serious   Reset registers, 2K 64-QAM 2/3, two Rayleigh paths at 30  A rise of the gain hold loads the AGC integrator with     fe_hold (the hold rises while a word waits,
                   Hz. Until FILL the tuner AGC integrates window by         the applied word and gives no word in that clock, so the  no word given). top_2k_rayleigh_30_hold and
                   window, and the fade moved its word by one LSB a symbol.  waiting word is dropped and the in-band gain takes the    top_8k_rayleigh_10_hold (known failures,
                   The word still waiting when the gain hold rose was given  level change (front-end datasheet, section 4.7). A tuner  300 and 150 symbols of lock required).
                   in the next gap as a tuner step, the demapper erased the  step taken outside tuner_band still erases its symbol
                   symbol after it, and that symbol spans the four sync      and loses outer sync the same way (known issues).
                   bytes in a row that end outer sync at the reset
                   OUTER_CFG.sync_miss, so o_lock fell 6.6 symbols after
                   first lock.
   U8    Serious   Two Rayleigh paths at 0 and 250 samples, 100 Hz, 2K       The anchor is first decided on the profile that ends the  trk_profile (scenario first_late),
                   guard 1/4, firmware in the moderate class. The            gathering of the extent hold, so a first path faded on    top_2k_rayleigh_100 (lock held 300.1
                   read-range anchor was set on the first profile after the  some of those profiles is among the held edges (tracking  symbols, known failure for its flagged
                   integer word, on which the first path was in a fade, so   datasheet, section 6.6). A first path faded on all of     packets).
                   the range started 85 samples before the second path. The  them is still read as a post-echo (known issues).
                   first path then read 433 samples after it, as a
                   post-echo inside the guard. The window moved about 240
                   samples later to centre that extent, and a third of the
                   decoded bits were wrong from first lock.
   U9    Serious   Reset registers, 2K 64-QAM 2/3, two Rayleigh paths at 30  The Viterbi decoder marks decoded bits near erased pairs  outer_stream, vit_stream (erased symbol,
                   Hz, after the fix of U7. A tuner step outside tuner_band  (near_erase). The outer decoder excuses missed sync       real loss). top_2k_rayleigh_30_hold (300.1
                   erased the symbol after it, whose four sync bytes missed  bytes so marked, up to 24 in a row, and fails a codeword  symbols), top_8k_rayleigh_10_hold (150.0).
                   in a row, so outer sync and o_lock fell. With the misses  with more than 8 marked bytes (outer decoder datasheet,
                   excused, an 8K hold delivered four packets from an        sections 3 and 5).
                   erased symbol as correct, because erased pairs decode to
                   zero bytes and an all-zero codeword is valid.
   ====  ========  ========================================================  ========================================================  ============================================

5. Review of the Tracking, Lock and Measurement Specification
=============================================================

The tracking loops and their lock detectors, the lock state machine with its
relocks and timeouts, the lock invariant, the measurement functions, TPS and
frame sync, and the register map were reviewed again from the specification
as it stands, by a reviewer who had no part in them. The figures below were
recomputed from the specification and agree with it.

* The reset lock thresholds stand for 0.0063 spacings and 24.4 ppm at guard
  1/4 and 0.0076 spacings and 29.6 ppm at guard 1/32, and the invariant
  thresholds are twice these.
* With the correction of symbol s acting from the guard of s + 2 and the
  error taken between window centres, the sampling loop at its reset gains
  (PI, ramp term off) has its largest pole at 0.70 to 0.74 when acquiring
  and 0.93 to 0.94 when locked over the four guards, and settles a step to
  1 % in 14 to 15 symbols. The carrier loop with the ramp term of its reset
  gains has its largest root at 0.850 and 0.876 when acquiring and 0.968 and
  0.974 when locked at guards 1/4 and 1/32, with overshoots of 24 % to 45 %
  and settling to 1 % in 24 to 155 symbols. Both sets of figures were
  recomputed from the loop equations and agree with section 7.7 of the
  tracking datasheet. The timing loop has poles of magnitude 0.71 and 0.50
  at the reset gains.
* From a filter at the opposite threshold, lock falls at most 4.6 symbol
  periods after a residual of twice the threshold begins (8K guard 1/32 at
  8 MHz), inside the 5.1 periods of the tracking datasheet and the six of the
  invariant. A residual that the loop itself reduces cannot stay above twice
  the threshold for six periods without four errors above it. A step of 2.3
  times the threshold residual in 8K guard 1/32 dropped o_lock after 3.58
  periods (``make test TESTS=top_8k_carrier_step``).
* Each step takes far less than its reset timeout. The correlator needs about
  58 ticks of ``TICK_CLOCKS`` in 8K guard 1/4 at 5 MHz with the reset average
  of four periods, and the integer search 4 windows. LOOP to LOCKED took 29
  windows in 2K in the tests below and needs about as many windows in 8K,
  because every count of the tracking and estimator steps is in windows. TPS
  frame sync needs at most about 152 symbols after the TPS cells begin,
  inside the (``frame_confirm`` + 1) × 68 = 204 symbols that the register
  notes set as the floor of ``TO_SYNC``.

The reviewer found no fault in the statistics and averaging windows lowered
below the count already reached, the per-carrier length taken at the start
of a measurement, the status and counter registers inside a held soft reset,
a statistics window cut by a retune, or the relock count after need_frame is
set while locked without frame sync (restart 19.9 symbols after the write
with TO_SYNC at 20). Tests for these cases were written from the
specification and passed (``make test TESTS="top_2k_window_lower
top_2k_flush_status top_2k_carrier_length top_2k_stats_retune
top_2k_frame_timeout"``). Since the in-band gain steps were confined to the
guard, top_2k_frame_timeout and top_2k_stats_retune fail on the assertion
of V6 alone, with every check of their own met. TPS frame and superframe sync were read against
the frame reference, the phase mismatch and the lock conditions, and gave no
case beyond T8. The cases below were shown.

.. table:: Findings on tracking, lock and measurement

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   V1    Minor     TPS_SYNC written with 0. Section 4.4 of the interface     Section 4.4 holds. TPS_SYNC.tps_sync_word 0 is now        ctrl_regs (0 with lane 0 strobed answers
                   specification says that tps_sync_word resets to a value   illegal, checked like the seeds when lane 0 or 1 is       PSLVERR, 0 in lanes 2 and 3 only answers
                   no write may set, but section 4.3 does not list it, so    strobed, in the field check, the register description     OKAY).
                   by section 4.3 the write is legal. With 0, any 16 equal   and the illegal-value table.
                   TPS bits match as the sync word or its inverse, frame
                   sync can be taken at a wrong symbol and phase_mismatch
                   then takes LOCKED back to LOOP.
   V2    Minor     TIM_GAIN 0x0F020101 (acq_kp 1, acq_ki 1), every field     The stable ranges are now stated, for the timing loop in  None (worked out; the largest roots of both
                   legal. With the one-profile delay of the tracking         section 7.1 of the tracking datasheet (0 < Ki < Kp·(1 −   datasheet tables agree with the review's).
                   datasheet, section 7.1, the timing loop has a pole of     Kp), so ki of at least 3 at kp 1 and at least kp + 1
                   magnitude 1.19 per profile (1.05 at kp 2, ki 2), and the  above) and for the carrier and sampling loops in section
                   window swings against the step limit as in T5, which      7.7. The settings stay legal and the range is left to
                   made only kp 0 illegal. The carrier and sampling loops    firmware.
                   are unstable at ki 0 for every kp (poles 1.07 to 1.33)
                   and at guard 1/4 at kp 0 with ki up to 4, none of which
                   is illegal.
   V3    Minor     Reset registers. TIM_LOCK.count is described as symbols   The register description now reads profiles under the     trk_timing (lock window against the model).
                   under the threshold, but the timing detector is updated   threshold. CAR_LOCK and SAM_LOCK keep symbols, because
                   once per profile, one every second symbol, so the reset   their detectors update once per symbol.
                   count of 8 takes 16 symbols (trk_timing locks at window
                   27 from a first profile at window 6).
   V4    Minor     Locked with LOCK_CFG.loop_wait 6 and the carrier          Section 8.6 now counts the six periods, for a loop that   top_2k_cover_carrier (lock falls one cycle
                   residual above its invariant threshold, firmware writes   a loop_wait write brings under the invariant or whose     after the write, relock without a flush, no
                   loop_wait 7. Section 8.2 keeps o_lock high in the cycle   threshold a CAR_LOCK or SAM_LOCK write moves below the    violation).
                   in which the write acts and drops it in the next, but     residual, from the later of that write and the rise of
                   section 8.6 counts the six periods from the rise of the   the residual, and the lock invariant checker does the
                   residual, so that cycle breaks the invariant whatever     same.
                   the design does.
   V5    Minor     LOCK_CFG.need_frame 1 with the reset timeouts (TO_SYNC    Closed. A relock that begins in SYNC now starts its       top_2k_relock_timeout (TO_LOOP lowered to 40
                   256, TO_LOOP and TO_FILL 200). SYNC may wait up to 204    count at 0, as one from LOCKED does, so LOOP counts       in SYNC: a carrier lock dropout at SYNC
                   windows for frame sync. A single loop lock dropout at     TO_LOOP afresh from the dropout (interface                window 50 must relock from LOOP into FILL
                   SYNC window 201 to 255 relocks into LOOP with the count   specification, section 8.3). Later returns in the same    without a restart), ctrl_lock (model and
                   kept, and LOOP, entered above its own timeout, restarts   relock keep that count, so a state that keeps cycling     directed dropout after SYNC passed TO_LOOP).
                   acquisition through AGC on its first tick instead of      still restarts within the largest tracking timeout.
                   relocking. With TO_SYNC at 200 the count could not pass
                   TO_LOOP in SYNC.
   V6    Medium    Acquisition restart by a step timeout, or a retune,       The gain is right by section 4.5. The assertion now       top_2k_frame_timeout, top_2k_relock_timeout
                   under traffic, after in-band gain steps were confined to  leaves out changes made by reset and flush and requires   and top_2k_stats_retune (known failures:
                   the guard. The flush lasts one clock and falls anywhere   every other change to come from a gain applied in the     every packet correct, lock invariant quiet,
                   in an FFT window, the in-band gain returns to unity as    guard. The three tests leave the known failures once      assertion a_gain_outside_window at the
                   the front-end datasheet (section 4.5) requires, and the   that change is merged and they pass.                      flush).
                   assertion that no gain changes inside a window fires, so
                   three tests that passed before now fail on it alone.
   W1    Serious   8K 64-QAM through a 0 dB echo at 0.9 Ng, 40 dB C/N. The   Both gains are held once the lock state machine has       top_8k_true_mer_echo (readout against the
                   block's own error sums to about −48.3 dB, so the MER      passed FILL while the level stays inside GAIN_HOLD. A     true MER at 40 dB C/N through the echo).
                   readout runs about 0.6 dB low, and a block that just      settled in-band gain that steps by a few hundredths of a  top_8k_64qam_echo (implementation MER back
                   meets 45 dB reads 1.2 dB low.                             dB between windows no longer biases the time              to its figure before the tuner word was
                                                                             interpolation.                                            confined to the guard).
   W2    Serious   A 0.5 dB in-band step between input symbols s − 1 and s.  A held step travels in the descriptor of the first        chest_echo (0.5 dB step, every pilot scaled
                   Output symbols s − 3 to s − 1 sit in the data delay at    symbol at the new gain, with its ratio and inverse. The   by its side). fe_hold (held steps, tuner
                   the old gain, and pilots scaled once for all give them    estimator scales each pilot by the side of the step it    band, measured step after a tuner change).
                   the new one (about 25 dB MER on three symbols). A tuner   and the output symbol lie on. After FILL the tuner word   top_2k_agc_step (packets after the steps
                   step lands inside a window after the tuner's own delay.   moves only outside tuner_band, the in-band gain takes     correct or flagged, MER back within 8
                                                                             out the measured step at the next window, and the symbol  symbols). top_2k_gain_static (no gain change
                                                                             after the change is erased by the demapper.               past FILL on a static channel, GAIN_CHANGES
                                                                                                                                       against the port).
   W3    Medium    Static 2K channel at 20 dB C/N. The lag-1 pilot           DOPPLER.spread comes from the ratio of the lag-2 and      trk_doppler (static channel at 15 dB C/N
                   coherence normalized by power drops by 0.0056, which      lag-1 pilot coherences, in which noise cancels (tracking  against the model). top_2k_doppler_static
                   reads as 85 Hz (150 Hz at 15 dB). A block that chose its  datasheet, section 6.5). Firmware chooses the Doppler     (static channel at 15 dB C/N reads below the
                   own lock settings from it would loosen lock on noise,     class from it (interface specification, section 8.7),     moderate class).
                   and a checker that read the block's choice would check    and the lock invariant checker takes the settings from
                   the block against itself.                                 the firmware's register writes.
   W4    Serious   2K guard 1/4, paths 0.9·Ng apart. With an anchor that     The anchor moves later only as far as the latest held     top_2k_sfn_first_fade (two Rayleigh paths
                   follows the earliest held path, a first path absent for   path needs to stay 2 samples inside the range, or after   0.8·Ng apart at 20 Hz, lock held 300
                   a whole hold moves the anchor to the second path, whose   the first path has been absent for TIM_ANCHOR.forget      symbols, no wrong packet) and trk_profile
                   pre-range is Nu/12. The first path then returns 0.9·Ng    profiles (64 at reset, 128 symbols). A fade leaves it in  (first path absent for 25 profiles, then
                   before it, reads as a post-echo beyond the guard, and     place (tracking datasheet, section 6.6).                  switched off for good with a forget time of
                   the window leaves it 315 samples outside the guard until                                                            16).
                   relock.
   W5    Serious   2K guard 1/4 with the range run from f − (P − Ng) to f +  The range runs from f − (P − Ng)/2 to f + Ng + (P −       top_2k_echo_ng_on and top_8k_echo_ng_on (0
                   Ng. A 0 dB echo at f + Ng and a path at f − 256 fall on   Ng)/2, so the echo at exactly Ng lies (P − Ng)/2 from     dB echo at exactly Ng switched on while
                   the same tap, the main lobe spans about ±2 taps, and      the wrap point, and a tap within 2 samples of either end  locked, lock regained within 16 symbols) and
                   part of it reads as an earlier path, which the anchor     of the range never becomes the anchor (tracking           trk_profile (the same echo in 2K and 8K, and
                   then takes.                                               datasheet, section 6.6).                                  a first path on the wrap point).
   ====  ========  ========================================================  ========================================================  ============================================

6. Review of the Profile Reading, Lock Meaning and Outer Sync
=============================================================

The reading of the profile period, the meaning of timing lock and o_lock,
the pilot phase decision and the outer sync rules were reviewed from the
requirements and the changed plan by a reviewer who had no part in them.
Each finding was checked by recomputing its case.

.. table:: Findings on the profile reading, lock meaning and outer sync

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   X1    Serious   Three equal static paths at 0, 250 and 500 samples, 2K    The reading is chosen by centroid. The correlator         acq_reading and trk_reading (unit, spreads
                   guard 1/4 (P = 682.7). Three readings of the profile fit  gathers the real part of its complex metric for the       of 250 samples, 0.9·Ng and Ng with the first
                   the guard. The averaged correlator metric peaks at 250    locked mode and guard over 2^TIM_ANCHOR.read_log2         path from −6 to +6 dB, three equal paths,
                   and its leading edge at 0.9 of the peak lies at 146, so   symbols and reports its centroid in the window frame.     one 8K case). top_2k_reading_* (top level,
                   a check by the edge keeps the anchor on the middle path,  Tracking gathers the held taps over the same symbols,     first path switched on after lock).
                   the first path sits 210 samples outside the span free of  compares the power-weighted mean delay of each candidate  top_2k_doppler_180.
                   intersymbol interference and the interpolator rebuilds    reading with the centroid by cross products, and moves
                   it a whole P away. Two Rayleigh paths 250 samples apart   the anchor when another reading is nearer by
                   make the edge flip whenever the first path's average is   TIM_ANCHOR.read_margin (acquisition datasheet, section
                   2.1 dB weaker.                                            5.1, tracking datasheet, section 6.7).
   X2    Serious   2K guard 1/4, one path centred at 256, a 0 dB path        Timing lock from FILL on means that every tap above the   trk_profile (fit against the channel),
                   switched on at +0.9·Ng arrives at 716.8, 205 samples      extent level of the latest profile lies inside the guard  ctrl_lock (fit in FILL, SYNC and LOCKED),
                   past the guard. Until the window moves there is           span of its window (LOOP_STATUS.tim_fit). A fall of the   the lock state machine proof. top_2k_sfn_on,
                   intersymbol interference, so lock must not be reported,   fit lowers o_lock in LOCKED until a profile fits again    top_8k_sfn_on, top_2k_sfn_off,
                   yet a restart of the estimator and the outer decoder on   and restarts neither the estimator nor the outer decoder  top_2k_echo_ng_on, top_8k_echo_ng_on,
                   that event loses packets that the outer code could still  (interface specification, sections 8.2 and 8.4, tracking  top_2k_pre_echo_on and top_2k_weak_echo_on
                   deliver.                                                  datasheet, section 7.2).                                  (o_lock low only while a window does not
                                                                                                                                       fit, and for at most 8 symbols).
   X3    Serious   After a loss of signal a timeout re-phases the window     While no restart is marked, missed sync bytes keep the    outer_stream (unit, bursts, slips of a 2K
                   with no restart mark and the kept byte phase is dead. A   byte phase, the packet counter and the Forney contents,   and an 8K symbol and of three and five
                   random byte matches 0x47 or 0xB8 twice in 256, so a rule  and only the byte that the counter expects counts at the  packets, the hold, a restart).
                   of clean misses holds the dead phase for about 850        kept phase. The search runs on while sync is held.        top_2k_symbol_removed,
                   symbols in 8K 64-QAM 7/8, while a short rule drops sync   OUTER_SYNC.sync_other confirmations of another phase      top_8k_symbol_removed, top_2k_flat_fade.
                   in a long fade that the loops ride through and loses the  move sync to it with the fill and the Forney contents
                   packets of the new hunt and fill.                         kept, and sync is lost at a restart or after
                                                                             4·OUTER_SYNC.sync_hold packets with no sync byte (outer
                                                                             decoder datasheet, section 3).
   X4    Serious   A 0 dB echo at Nu/4 switched on while locked gives power  Raw sums are kept, and the decided phase is held through  chest_pilot_phase (unit, switch-on and
                   of 4, 2, 0 and 2 on the four pilot offsets. With two      CHEST_CFG.phase_run disagreeing symbols in a row (4 at    switch-off at all four phases, a steady echo
                   symbols of history from before the switch and two from    reset). Only the end of such a run raises                 at Nu/4, 20 dB gain steps, a true phase jump
                   after it, the raw sums give 7.1 for the right phase and   pilot_phase_fail. The TPS frame position is checked       dropped after exactly phase_run symbols).
                   8 for a wrong one, and a check that drops the phase on    against the phase by the same rule (channel estimator     tps_frames. top_2k_echo_ng_on,
                   its first disagreement restarts the estimator.            datasheet, section 4.2, TPS datasheet).                   top_8k_echo_ng_on.
   ====  ========  ========================================================  ========================================================  ============================================

7. Findings of the Reception Work
=================================

The losses under Rayleigh fading were traced on the unit boundaries of the
block against the floating-point model's decode of the same captures at the
block's window positions (verification plan, section 4.6). The findings below
came from those runs.

.. table:: Findings of the reception work

   ====  ========  ========================================================  ========================================================  ============================================
   Row   Severity  Failing case                                              Fix                                                       Test
   ====  ========  ========================================================  ========================================================  ============================================
   Y1    Serious   top_2k_rayleigh_100, reset settings, seed 1. After the    The tuner word is given only in the gap after a window,   fe_hold (every tuner word after the fill
                   estimate fill every tuner word change set an erase mark   so its step reaches the FFT input in the guard, and the   falls in the gap). top_2k_rayleigh_100 (604
                   on the next window, and the demapper erased every cell    in-band gain takes out the measured step at the next      packets, none flagged, no decoded bit
                   of that symbol. At 100 Hz the word moved every 8 to 32    window. The erase mark is removed from the descriptor     wrong), top_2k_agc_step.
                   symbols and each erased symbol flagged 10 to 14 packets   and the demapper, and the symbol is decoded (front-end
                   (182 of 604 in all), although the erased symbols had the  datasheet, section 4.7). This replaces the erasure that
                   MER of their neighbours.                                  U7 and U9 describe, and the outer sync flywheel of X3
                                                                             replaces the excuse of U9, whose rule that fails a
                                                                             codeword with more than 8 marked bytes stays.
   Y2    Serious   top_2k_rayleigh_30_hold, seed 1, after Y1. The first      The estimator holds its own extent (channel estimator     chest_extent (hold, narrow and union).
                   path faded for longer than the extent hold (8 profiles),  datasheet, section 4.8). A measurement of the held set    top_2k_rayleigh_30_hold (0 of 1,112 packets
                   the extent fell from 250 to 1 to 3 samples and set 0 was  or a wider one is taken at once, and a narrower one only  flagged, no decoded bit wrong),
                   centred on the second path. The 42 flagged packets of     at the 64th symbol in a row (32 profiles), while the      top_8k_rayleigh_10_hold (0 of 2,228, no bit
                   the run fall while the first path returned under the      held extent covers it as well. The interface is           wrong).
                   narrow set.                                               unchanged. Row Y3 is not fixed by this, and the gap of
                                                                             the block's MER to the model over symbols 98 to 113 is
                                                                             now 4.0 dB (22.4 against 26.4 dB). Y10 is not affected,
                                                                             because the window follows the tracking unit's extent,
                                                                             not the estimator's.
   Y3    Serious   top_2k_rayleigh_30_hold. The window walks by +4 samples   Fixed with Y10. The walk came from the decay of the       top_2k_rayleigh_30_hold: 3 window moves (37
                   every second symbol from symbol 90 to 120 and back by     tracking extent while the first path faded (span 32 down  before), MER over symbols 98 to 113 26.8 dB
                   symbol 160. Over symbols 98 to 113 the block's equalized  to 1 sample), as in Y10. The MER loss did not come from   against the model's 26.4 dB (estimate error
                   MER averages 14.3 dB and its estimate error −14.1 dB,     the walk, because with the walk removed and the window    −22.9 against −22.6 dB), lock held 300.1
                   while the model on the same windows gives 25 to 27 dB     held still from symbol 74 to 127 the MER over symbols 98  symbols, 1,223 packets, none flagged.
                   and −21 to −23 dB.                                        to 113 stayed at 22.4 dB. It came from the estimator's
                                                                             held extent, which took the narrowed extent of the
                                                                             second path at once because its set (2) was not lower
                                                                             than the held one. Its centre moved from 170 to 233
                                                                             samples and the faded path fell outside set 2. The
                                                                             window extent is now also the extent sent to the
                                                                             estimator (tracking datasheet, section 6.3).
   Y4    Medium    top_2k_doppler_180 after X1. The reading moves once to    Fixed with Y26. The first comparison comes at symbol      top_2k_doppler_180.
                   the true first path and stays, lock is held 300 symbols,  65.2, before first lock, and lock is held 300.1 symbols
                   but 230 of 279 packets are flagged. Starts of the read    from symbol 102.3 with none of 279 packets flagged in
                   range jump by about 85 samples while locked.              the locked period, where the model on the same capture
                                                                             flags 12.
   Y5    Minor     The outer flywheel after a removed symbol. Codewords      Fixed. The confirmation that reaches                      outer_stream (8K slip 20 packets never left
                   that straddle the slip leave flagged, and the codewords   OUTER_SYNC.sync_other moves sync to the new phase with    against a bound of 21, was 36, first correct
                   of the new phase before the first group start after the   the fill, the Forney contents and the output kept (outer  packet 12; 2K slip 1 and 18; failing on the
                   new phase is gained never leave, so an 8K symbol of 19.5  decoder datasheet, sections 3.3 and 3.4), so only the     earlier RTL). top_2k_symbol_removed (passes:
                   packets costs 49 packets in the unit test.                packets of the removed bits and the one cut at the move   1 missing of 12 carried, 37 packets against
                                                                             are lost and delivering never falls. The first correct    35). top_8k_symbol_removed (20 missing of 31
                                                                             codeword of the new phase is at most packet 17 at the     carried).
                                                                             reset values (was 23).
   Y6    Critical  top_8k_symbol_removed. One 8K 64-QAM 7/8 symbol is        Fixed. Codewords of doubtful group phase leave flagged    outer_stream (slip of 5 whole packets,
                   removed from the ADC stream while locked, with no         (outer decoder datasheet, section 3.6): once a 0xB8 off   failed with 5 unflagged wrong packets on the
                   restart mark. The outer decoder keeps its packet counter  the kept group start and a 0x47 on it show a moved group  earlier RTL). top_8k_symbol_removed (known
                   through the slip and delivers 8 packets unflagged with    phase, every codeword leaving the deinterleaver is        failure for the other listed reasons, 0
                   the wrong descrambling before the new phase is taken.     tagged, and the tag travels with it through the RS        unflagged and wrong).
                                                                             stages to the descrambler. A correct codeword whose
                                                                             first byte is not the expected sync byte is flagged with
                                                                             those after it until a correct 0xB8 starts a group.
                                                                             top_8k_symbol_removed delivers no packet unflagged and
                                                                             wrong (was 8) and still fails on the listed packet
                                                                             counts and o_lock.
   Y7    Serious   top_8k_acq_echo_050 to _080 with TIM_ANCHOR.read_log2 at  Fixed. cdm_acq_read compared the window shift with Nu/2   acq_reading (8K single taps after shifts of
                   5. A static 0 dB echo at 0.5 to 0.8 Ng in 8K: o_lock      at the width of an FFT address, where 8K's Nu of 8192     100, 4000 and 8000 samples, exact centroid,
                   falls 22 symbols after first lock in LOCKED and 10,752    does not fit, so the threshold was 0 and every positive   failing before the fix). top_8k_acq_echo_090
                   decoded bits are wrong, while the same test passes with   shift read as shift − 8192. The comparison is now made    with the check on at reset.
                   the check off.                                            at the position width of the acquisition package, and     top_8k_acq_echo_050 to _080 were not rerun.
                                                                             TIM_ANCHOR.read_log2 resets to 5, so the check is on
                                                                             from acquisition.
   Y8    Serious   Testbench. CHEST_CFG.phase_run 0 is illegal, and the      The firmware model keeps the reset value of the other     Every top-level test.
                   firmware model wrote CHEST_CFG with the pilot seed        CHEST_CFG fields when it loads the pilot seed.
                   alone, so the write answered PSLVERR, the seed stayed 0
                   and no top-level test locked.
   Y9    Critical  top_2k_signal_loss, seed 1. The signal is cut while       Fixed. A codeword that RS takes as correct whose first    outer_stream (zeros with no erasure mark
                   locked. The lock state machine goes to LOOP at symbol 92  byte is not the sync byte that the packet counter         while sync is held, failed with 9 unflagged
                   and restarts at 155.2, and until then the outer decoder   expects, such as the all-zero word of a silent input, is  wrong packets on the earlier RTL).
                   holds its byte phase through the missed sync bytes. Near  flagged, and so are the codewords after it until a        top_2k_signal_loss (passes, removed from the
                   symbol 152 it delivers 3 packets unflagged that were      correct 0xB8 starts a group or sync is gained (outer      known failures).
                   never transmitted. The test passed before the outer       decoder datasheet, section 3.6). top_2k_signal_loss
                   flywheel (X3).                                            passes: 131 packets, 55 flagged, none missing, none
                                                                             unflagged and wrong.
   Y10   Serious   top_2k_sfn_first_fade, two Rayleigh paths 410 samples     Fixed. The timing error and the extent sent to the        trk_profile (first_long_fade, 40 profiles
                   apart at 20 Hz in 2K guard 1/4. The first path stays      estimator are formed from a window extent (tracking       without the first path, failed on the
                   below the extent level for longer than the extent hold,   datasheet, sections 6.3 and 6.4). It takes a wider        earlier RTL). top_2k_sfn_first_fade: lock
                   the window moves later by 4 samples a profile, 116        chosen extent at once and keeps a narrower one off for    held 300.1 symbols, 606 packets, none
                   samples by symbol 177, and the first path returns 61      up to forget profiles (128 symbols at reset) while the    flagged, no decoded bit wrong, one window
                   samples ahead of the guard span, so the fit is right and  union of the two fits the guard span and the read range.  move (the first).
                   o_lock falls 115.9 symbols after first lock. A run        The anchor and the jump test keep the chosen edges.
                   before timing lock meant the fit held lock but flagged
                   39 of 557 packets.
   Y11   Medium    top_2k_doppler_readout_45 reads 66.0 Hz for 45 Hz and     Fixed in part. Each pass keeps a gain factor updated      trk_doppler (two gain-step cases from the
                   top_2k_doppler_readout_100 reads 126.4 Hz for 100 Hz.     from the descriptor's gain_inverse, and the lag-1 and     reference, 7 of 8 readouts off by up to
                   The floating-point reference of the readout gives the     lag-2 pass sums are scaled by the product of their        1,070 LSB on the earlier RTL).
                   register's values within 2 LSB on the block's own         symbols' factors before they enter the block sums         top_2k_doppler_readout_45 (known failure),
                   pilots, and the limit on the true channel and on the      (tracking datasheet, section 6.5). The 100 Hz readout     top_2k_doppler_readout_100.
                   model's pilots. The block's pilots carry the front end's  reads 93.2 to 97.4 Hz. At 45 Hz the first block reads
                   gain, which moves by −6.9 to +9.2 dB between symbols,     56.1 Hz against a limit of 55 Hz, from gain that no
                   and the readout of the tracking datasheet (section 6.5)   descriptor gives: the moves of the tuner word before
                   did not take it out.                                      LOCKED (Y21).
   Y12   Serious   top_2k_echo_ng_on and top_8k_echo_ng_on switch on a 0 dB  Not changed. The test channel or the judgement of late    top_2k_echo_ng_on, top_8k_echo_ng_on (known
                   echo of phase 0 at exactly Ng = Nu/4, which nulls every   flags against the model's decode of the same capture is   failures).
                   fourth carrier. The floating-point model decoding the     a decision for the test plan. Listed in the known
                   capture at windows free of ISI flags 126 of 126 packets   issues.
                   in 2K 64-QAM 2/3 and 142 of 185 in 8K, so the flagged
                   packets after 12 symbols are the channel's, not the
                   block's. With the echo at 1 rad, at 508 samples or at
                   0.9 amplitude the model flags none.
   Y13   Medium    top_2k_sfn_off. The 6 flagged packets counted as late     Not changed. The check window of the switch tests could   top_2k_sfn_off (known failure).
                   are codewords lying wholly in symbols 64 to 68, before    open 3 symbols before the switch. Listed in the known
                   the switch-off at symbol 69, because time interpolation   issues.
                   takes pilots of up to 3 symbols after the switch. The
                   model on a synthetic switch-off flags 7 codewords wholly
                   before the switch.
   Y14   Serious   top_8k_symbol_removed. After the relock at symbol 79.00   Fixed in part. A run of disagreeing symbols that follows  chest_pilot_phase (moves, two removals,
                   that follows the loss of the pilot phase, o_lock falls    one new phase throughout moves the pilot phase in place,  repeats), top_8k_symbol_removed (known
                   again 1.53 symbols later with every loop, the pilot       and a strong symbol, whose metric is at least 3/2 of the  failure), top_2k_symbol_removed.
                   phase and outer sync up, when the outer decoder leaves    held phase's, counts twice (channel estimator datasheet,
                   the dead byte phase about 14.6 symbols (some 280          section 4.2). The phase is no longer lost, the history
                   packets) after the slip, where the outer decoder          restarts at the move, and LOCKED passes through FILL
                   datasheet (section 3.4) bounds the loss at about 1.4      with no flush and no mark. In the long tier the decoded
                   symbols.                                                  bits are right again 12.00 symbols after the removal
                                                                             (the relock came 13 symbols after it before), o_lock is
                                                                             low 6.00 symbols, and 157 codewords past the removed
                                                                             symbol's are not correct against the test's 23, which no
                                                                             estimator that needs a four-symbol history can meet
                                                                             (Y31).
   Y15   Medium    top_2k_reading_250_p6, first path switched on at +6 dB    Fixed in part. The candidate share was taken from bin b   trk_reading (ahead_lobe_6dB, failed before
                   250 samples ahead of the second, reading check on. The    alone, and the lobe of the +6 dB path left 216 of 31,206  the fix with the first edge a period away).
                   reading moves once and ends on the wrong reading,         in the bin before its peak bin, so that path was no       top_2k_reading_250_p6 (known failure).
                   EXTENT.span 433 for paths 250 apart, with the centroid    candidate and the check moved the anchored reading a
                   at 527 near the 522 that the true reading gives, so 23    whole period. The share is now taken over the run of
                   of 24 windows hold a path outside the guard span and 12   occupied bins that starts at b (tracking datasheet,
                   packets are flagged.                                      section 6.7), and EXTENT.span reads 251 with no window
                                                                             outside. The codewords stay flagged because the
                                                                             estimator's extent hold, which is not changed, keeps the
                                                                             union of the two readings, one profile period wide, on
                                                                             set 3 for 64 symbols (channel estimator datasheet,
                                                                             section 4.8).
   Y16   Medium    Reading sweep, testbench. In top_2k_reading_250_m6,       Fixed in the testbench. The test waits for                The reading sweep tests. _250_m6, _250_0,
                   _461_m6, _461_p6, _512_m6, _512_p6 and _250_0 the single  TIM_READING.moves to change within 2^(n+1) + 2 symbols    _461_m6, _461_p6, _512_m6, _512_p6 and
                   anchor move comes 44 to 48 symbols after the switch,      of the last window jump, fails when none comes while a    _three now pass, the move 36.9 to 44.3
                   while the test judges windows and o_lock from 2^n + 16    window since the jump holds a path outside, and judges    symbols after the last jump against a wait
                   symbols on, so 1 to 5 windows with a path outside fall    windows, o_lock and the packets whose codewords lie       of 66. _250_p6 still fails (Y15).
                   into the checked span. The tracking and acquisition       wholly in the judged symbols from the end of that wait.
                   datasheets (sections 6.7 and 5.1) let the move come up
                   to about 2^(n+1) symbols after the last window jump.
   Y17   Serious   fe_agc, loop settings at reset, AGC_INIT 0xF00 loaded by  The sum is widened to hold a full integrator plus the     fe_agc (both ends of the range at loop gains
                   a restart, no signal, so every window reads adc_power     largest error (the waiting step taken off) at loop gain   2^-4 and 2^0, expected words from the rule
                   4095. The tuner word went 0xF00, 0xFF1, 0x000, 0x0F1,     2^0, so the clamp of the front-end datasheet (section     of section 4.7).
                   0x1E3, and at loop gain 2^0 one window took 0xF00 to      4.7) holds and the word stays at 0xFFF.
                   0x000. The integrator's sum had the integrator's width
                   and wrapped negative above 4095.99, so the lower clamp
                   set the gain to 0.
   Y18   Medium    ctrl_regs. A legal CHEST_CFG.pilot_seed, ED_SEED or       Both assertions hold only where the reset was high in     ctrl_regs (one-cycle reset after each seed
                   TPS_SYNC followed by a reset of exactly one cycle fired   the cycle before. Every other assertion under rtl/ that   and the sync word, with a read in the first
                   a_seeds_kept, which compared each seed in the first       takes $past, $stable, $changed, $rose or $fell was read,  cycle after it), fe_agc (one-cycle reset).
                   cycle out of reset with its value before the reset edge,  and none of the others can fire on a reset of one cycle.
                   and stopped the simulation. a_update_on_change of the
                   tuner AGC fired the same way when the word differed from
                   its reset value.
   Y19   Serious   top_2k_rayleigh_99_moderate, seed 1. The estimate error   Fixed in part. The tracking unit splits its common phase  trk_rot, chest_common_phase,
                   of symbols 134 to 137 was −13.5, −9.8, −8.5 and −11.2     into a smooth phase, which turns by the angle of a        top_2k_rayleigh_99_moderate and
                   dB, where the model on the same windows has −16.0,        leaked, power-weighted sum of the pilot sums and takes a  top_8k_doppler_45 (known failures),
                   −13.8, −12.8 and −14.5 dB, and these symbols held 6,821   strong step whole (Y29), and the bend that is left. The   top_2k_doppler_readout_100,
                   decoded bit errors against the model's 201. The block's   bend travels with every carrier, the estimator turns its  top_2k_detector_fast,
                   rotated cells carried a common phase that turned by 6 to  pilots back by it and its estimate of symbol t by −b_t,   top_2k_detector_moderate.
                   24° a symbol there, and mostly by less than 5° away from  and the carrier loop's residual stays in the smooth
                   the fades.                                                phase (tracking datasheet, section 4.4, channel
                                                                             estimator datasheet, section 4.1). In the long tier
                                                                             top_2k_rayleigh_99_moderate flags 27 of 1,112 packets of
                                                                             the locked period (2.43 %, the model 19) with 5,917
                                                                             decoded bits wrong against the model's 5,267, within the
                                                                             bit limit, and top_8k_doppler_45 flags 14 of 1,114 (1.26
                                                                             %) with 895 bits wrong against the model's 2.
                                                                             top_2k_doppler_readout_100 and top_2k_64qam_echo_floor
                                                                             pass. Listed in the known issues.
   Y20   Serious   top_2k_rayleigh_99_moderate with Y19. In a deep fade      Fixed. Every span that ended while the in-band gain held  fe_hold (14 dB fade held back three spans:
                   the tuner word moved by 207/16 dB at once at symbol 218,  a word back moved the tuner integrator again. Such a      two words of 96, the earlier RTL gave one of
                   under the gain hold. The step is described from a table   span now leaves the integrator alone (front-end           192). top_2k_rayleigh_99_moderate.
                   of up to 96/16 dB, so the estimator scaled the pilots     datasheet, section 4.7), so no word after fill moves by
                   across it by 6 dB only, the estimate error of symbols     more than 96. Lock is then held from symbol 55.1 to the
                   216 and 217 was −9.3 and −4.8 dB against −11.2 and −10.6  end of the run at 355.2. Why a step described 6.9 dB
                   dB for the model, and o_lock fell at symbol 222.1 in      short cleared the guard fit was not traced.
                   LOCKED, on the guard fit, with the three loop locks and
                   the pilot phase set.
   Y21   Serious   top_2k_rayleigh_99_moderate after Y20. In LOOP, from      Not fixed. A rule that described every tuner word while   top_2k_rayleigh_99_moderate (known failure).
                   symbol 18 to 37, the tuner word changes twice a symbol    windows run, moved it by at most 96 and spaced it 8
                   by up to 24/16 dB, in the gap after a window but with no  windows from the last described step was built and
                   step description, because only the steps under the gain   tried. fe_hold reproduced the cause on the earlier RTL
                   hold are described. The estimator mixes pilots taken at   (44 undescribed words, two in some gaps) and passed with
                   different gains, and symbols 25 to 30 hold 10,383         the rule, but top_2k_rayleigh_99_moderate got worse
                   decoded bit errors against the model's 206 (MER 10.1      (9,123 bit errors before lock, 101 of 1,112 flagged in
                   against 17.7 dB). 28 of the run's 46 flagged packets      the locked period), because the in-band gain, not held
                   come before first lock at symbol 55.1.                    before fill, then took the fade between the words with
                                                                             steps that no descriptor gives. The first DOPPLER block
                                                                             of top_2k_doppler_readout_45 went from 56.1 to 49.9 Hz.
                                                                             A mend must describe the in-band gain's steps as well
                                                                             once windows run. Not taken, listed in the known issues.
   Y22   Serious   top_2k_image_lock_mer, 2K 64-QAM 2/3 guard 1/4,           Fixed. After a move of the reading check the carrier and  trk_loops_reacquire (integrator against the
                   noiseless 0 dB echo at 460.8 samples, a start that        sampling loops wait until the guard fit has fallen and    loop model, failed on the earlier loop).
                   acquisition reads on the Nu/3 image of the profile        risen again, then clear the ramp accumulator and take     top_2k_image_lock_mer,
                   period (EXTENT.span 223). While the reading is on the     lock_count updates with the acquisition gains (tracking   top_2k_image_lock_mer_b,
                   image the carrier and sampling loops integrate errors     datasheet, section 7.9). The tracking kr, the lock bit    top_2k_lock_mer_start_246.
                   from windows that hold a path outside the guard span.     and the detector are kept, so a held lock stays up.
                   The anchor move corrects the reading but leaves that
                   frequency in the loops, whose tracking gains remove it
                   slowly, and the first 8 symbols after lock lie at 43.38
                   to 44.78 dB against the transmitted cells.
   Y23   Serious   top_8k_image_lock_mer, 8K 64-QAM guard 1/4, noiseless 0   Fixed. Each loop reports its re-acquisition for           ctrl_lock (the flag toggled at random
                   dB echo at 1843.2 samples read on the image (EXTENT.span  lock_count + 7 updates, and the tracking unit joins this  against the model, failed with the SYNC gate
                   889), after Y22. The lock state machine entered LOCKED    with the wait for the fit into the status field           removed), trk_loops_reacquire.
                   at symbol 69.4 in the middle of the loops'                reacquiring. SYNC does not enter LOCKED while it is set,  top_8k_image_lock_mer (lock at symbol 77.3,
                   re-acquisition, before the estimator had passed the       and it does nothing in LOCKED, so a held lock is never    worst 58.03 dB, none of 563 packets
                   symbols it started on. The first three symbols after      dropped by it (interface specification, sections 8.2 and  flagged).
                   lock read 34.85, 43.05 and 43.47 dB and 9 of 446 packets  8.4, control unit datasheet, section 6).
                   after lock were flagged.
   Y24   Serious   top_2k_doppler_readout_180, two 0 dB Rayleigh paths 250   Fixed. The first extent after a move of the reading       chest_extent (reread case, −4.2 dB on the
                   samples apart at 180 Hz. After the reading check moved    check carries the new field reread, and the estimator     earlier RTL, −73.5 dB now), trk_reading (the
                   the anchor from the image (span 434) to the true          takes that extent at once with no union and no narrowing  flag on exactly the first extent after each
                   reading, the estimator's extent hold kept the union of    run (channel estimator datasheet, section 4.8, tracking   move). top_2k_doppler_readout_180 (9 of 153
                   the old and new extents for 64 symbols on set 3, the      datasheet, section 6.3).                                  flagged in that period).
                   estimate error was −8 to +3 dB against the model's −14
                   to −20 dB, and 54 of 153 packets of the locked period
                   97.2 to 263.1 were flagged where the model flags none.
                   The hold treated a move of the reading as a path fade.
   Y25   Medium    top_2k_doppler_readout_180 at symbols 263.1, 351.1 and    Fixed. The extent level follows a rising peak in whole    trk_profile (image_rise fails on the earlier
                   359.2. A tap 19 to 20 dB below the peak at ±P/4 (170.7    steps of 3 dB: it is T·2^k with T taken from the          RTL with span 425 and a jump, weak_rise),
                   samples) passes the extent level, because section 6.3 of  previous peak and k the largest step from 1 to 7 by       top_2k_doppler_readout_180,
                   the tracking datasheet measures the level against the     which the profile's own peak exceeds it, and stays at T   top_8k_doppler_readout.
                   previous response's peak, and the peak rose by 7.2, 9.6   when the peak falls (tracking datasheet, section 6.3).
                   and 3.7 dB. EXTENT then reads 421, 423 or 514, the fit    Each tap is compared with the eight levels as it arrives
                   falls and the window jumps by 85, 84 or 46 samples.       and the pair of edges is chosen on the clock after the
                                                                             last tap, so the latency is unchanged. The scan moved
                                                                             into cdm_trk_scan, which brought cdm_trk_profile to 549
                                                                             lines of logic. top_2k_doppler_readout_180 holds lock
                                                                             from symbol 102.1 to the end of its run with none of 642
                                                                             packets flagged, and top_8k_doppler_readout holds lock
                                                                             from 56.1 with 12 of 2,702 flagged. A rise of 2.3 dB (k
                                                                             = 0) still lets images 13 to 14 dB down through, with no
                                                                             lock fall seen.
   Y26   Serious   top_2k_doppler_180 (Y4). The first centroid of the        Fixed. The acquisition unit sends the window shift W      trk_reading (jump_250 and creep_250 fail on
                   reading check, gathered by symbol 49.7, is dropped by a   with the centroid, and cdm_trk_centroid holds the value   the earlier RTL), top_2k_doppler_180,
                   window jump, the gather restarts at the Earlier move of   in the frame of the latest profile, so a jump no longer   top_2k_rayleigh_28_fixed@seed7,
                   symbol 57.2, and the first comparison comes at symbol     drops a centroid that was already placed in the new       top_2k_acq_echo_461_start, top_2k_sfn_on.
                   91.2, after o_lock has risen at 83.8 on the image.        frame, and the earlier mend's wrong moves, which carried
                                                                             such a centroid by the jump a second time, are gone.
                                                                             Before the first comparison window jumps keep the gather
                                                                             and the waiting centroid, rule moves of the anchor are
                                                                             summed and restart the gather only beyond ±12 thirds,
                                                                             and 2^(n−2) profiles are enough to compare. From the
                                                                             first comparison on the earlier rules apply (tracking
                                                                             datasheet, section 6.7). top_2k_doppler_180 compares at
                                                                             symbol 65.2 and holds lock 300.1 symbols from symbol
                                                                             102.3 with none of 279 packets flagged,
                                                                             top_2k_rayleigh_28_fixed@seed7 holds lock 300.1 symbols
                                                                             from 91.8 with none of 741 flagged, and
                                                                             top_2k_acq_echo_461_start locks at 60.6 (80.6 before)
                                                                             with its first correct packet at 55.2.
   Y27   Medium    Found by reading. After a move of the reading check the   Fixed. The wait ends with no re-acquisition when the fit  trk_loops_reacquire (77 fit-wait slots
                   carrier and sampling loops wait for the guard fit to      is still set at the fourth profile after the move that    against a model of the rule, one re-
                   fall and rise again (Y22). After a move that never        updates the fit, and profiles held for a fade do not      acquisition too many at slot 17 on the
                   lowers the fit the wait stayed armed with no limit, and   count (tracking datasheet, section 7.9). The wait is a    earlier logic).
                   a later fall and rise for another cause started a re-     module of its own, cdm_trk_reacquire.
                   acquisition and set reacquiring, which holds SYNC for
                   lock_count + 7 updates.
   Y28   Serious   top_2k_rayleigh_28_fixed@seed3, fixed class, two 28 Hz    Not fixed. Clearing the ramp at first lock in the fixed   top_2k_rayleigh_28_fixed@seed3 (new, known
                   Rayleigh paths 250 samples apart. During acquisition the  class held this draw 300.1 symbols with none of 781       failure).
                   carrier ramp accumulator reaches −31,152 (about −0.0019   packets flagged in a trial, but it is expected to cost
                   spacings a symbol) while the error stays within ±800.     the drift tracking of top_2k_drift, which relies on the
                   Without accumulation the first lock keeps it, the         ramp learned during acquisition, and it was not run
                   tracking gains take it out too slowly, the carrier        against the regression. How the fixed class treats the
                   residual reaches 0.0402 spacings against 0.025 and        acquisition ramp at first lock is to be decided in the
                   car_lock falls at symbol 54.7, 10.0 symbols after first   specification first. Listed in the known issues.
                   lock (300 held required, 64 packets, none flagged).
   Y29   Serious   top_2k_detector_fast with the common phase split into a   Fixed. A strong pass, whose pilot sum lies within one     top_2k_detector_fast,
                   smooth phase that follows a leaked, power-weighted pilot  top bit of the leaked sum, that leaves the smooth rate    top_2k_detector_moderate, trk_rot (rate step
                   sum and a bend (Y19). The leak needs about eight passes   by more than 1/16 turn is taken whole by the smooth       case).
                   to catch a carrier step of 0.1 spacings, and the pilots   phase, and the leak restarts from it (tracking
                   in between carry the step, so o_lock fell 6.00 symbols    datasheet, section 4.4). An exact top-bit power test
                   after the step, rose at symbol 71.1 and fell again 39.89  gave the same failure.
                   symbols later.
   Y30   Medium    chest_pilot_phase on the merged estimator. The testbench  Fixed in the testbench. The status is taken at the first  chest_pilot_phase (mutant rows 93, 94, 119,
                   took the pilot phase status at the first input cell of    cell that leaves the turning CORDIC, where the estimator  122 and 125 killed).
                   each symbol, but the turning CORDIC in front of the       reads it. Every mutant row of the test was run again on
                   estimator delays the cells by 21 clocks, and the          the fixed testbench.
                   decision of the symbol before is due 12 clocks after its
                   last turned cell (channel estimator datasheet, sections
                   4.2 and 6), 33 clocks after the last input cell against
                   32 between cells. Every scenario then read ok low at
                   symbol 4.
   Y31   Serious   top_8k_symbol_removed. The test counted the bound of the  The test now finds that packet by aligning the decoded    top_8k_symbol_removed (known failure),
                   outer decoder from the codewords of the removed symbol,   bits with the transmitted bits after the slip, requires   top_2k_symbol_removed (packet 0 of the new
                   where the outer decoder datasheet (section 3.4) counts    every codeword from n packets after it to leave correct   phase is codeword 86 and every codeword from
                   it from the first packet of the new phase whose bits are  and at most ⌈B/1632⌉ + 1 packets to be missing (21 in 8K  packet 0 + 17 on is correct).
                   decoded without error (n = 17 at the reset values), and   64-QAM 7/8, 2 in 2K QPSK 1/2), and keeps the count from
                   it did not bound the packets missing. With the pilot-     the removal, because no document bounds the time from a
                   phase move of Y14 that packet is codeword 1451, 12.04     removal to the first correct bits. The 4 late codewords
                   symbols after the removal, and 4 codewords from codeword  of the outer decoder's move are not traced. Listed in
                   1468 (packet 0 + 17) on still leave not correct.          the known issues.
   Y32   Medium    Fading check of the testbench. Packets lost while o_lock  Fixed in the testbench. Every lock period now fails on    Every Rayleigh and Doppler test of the long
                   stayed high were never counted, because the scoreboard    any packet lost while o_lock stayed high since the        tier.
                   allows a gap after any decoder restart or loss of outer   previous delivery, the block's wrong bits are counted
                   sync, and wrong decoded bits that lay past the end of     over every bit its checker compared in the period, and
                   the model's decode were not counted against the limit of  top_2k_doppler_static is judged like the other Doppler
                   twice the model's. top_2k_doppler_static had no fading    tests (verification plan, section 4.6). Each check was
                   check at all.                                             seen to fail on a broken copy of the stimulus or of a
                                                                             record.
   Y33   Medium    Found by reading. After a move of the pilot phase in      Not fixed. The frame index is to move with the phase      None yet.
                   place (Y14) the TPS frame index is kept, so it is one     (TPS unit), stated in the control unit datasheet,
                   off the new phase. With TPS frame sync held, the phase    section 6. Listed in the known issues.
                   mismatch would rise after phase_run symbols and send
                   LOCKED to LOOP until TO_LOOP. The earlier drop of the
                   phase had the same hazard. Neither symbol-removal test
                   holds frame sync at the removal.
   ====  ========  ========================================================  ========================================================  ============================================
