==============================
Chertsey-DEMOD Known Issues
==============================

1. Open Items
=============

Each line below is a feature not complete, a failing test, a missed or
unmeasured target or a weakness found by a test, a review or by reasoning.
Work may land with them. A release has every feature and no known data
corruption or hang. The failing tests are listed in ``dv/known_failures.txt``
and do not fail ``make test``.

1.1 Features not complete
-------------------------

The features below are built only in part.

.. table:: Features not complete

   ==========================================  ==============================================================
   Feature                                     State
   ==========================================  ==============================================================
   Lock through Doppler and phase noise        Under two Rayleigh paths at 100 Hz lock is reached at symbol
                                               70.0 and held over the 40 symbols of top_2k_rayleigh_100, to
                                               the end of the run. Before the carrier ramp term was merged the
                                               carrier detector cleared lock near symbol 114 of the same case,
                                               because the carrier word follows the Doppler by more than the
                                               invariant's residual, and longer runs have not been simulated.
                                               Under phase noise of 20 Hz linewidth in 2K lock is withheld for
                                               the same reason (tracking datasheet, section 7.6). Packets stay
                                               correct or flagged in both.
   ==========================================  ==============================================================

1.2 Failing tests
-----------------

The test below fails in the latest run of ``make test``.

.. table:: Failing tests

   ==========================================  ==============================================================
   Test                                        Reason
   ==========================================  ==============================================================
   top_2k_budget_flat                          The ADC line reads −59.1 dB against its limit of −62.0 dB. The
                                               tuner AGC word steps by 0.13 dB inside the FFT window of
                                               symbol 59, the symbol of first lock, which reads −47.6 dB
                                               while the other 19 symbols read −64.0 to −64.6 dB. The timing
                                               extent hold moved first lock from symbol 47 to 59, so the last
                                               AGC update before its locked dead band now falls inside the
                                               measured symbols. Every other line passes and the equalized
                                               MER is 55.1 dB. The test passed before that change.
   ==========================================  ==============================================================

1.3 Targets
-----------

The customer targets and sign-off aims below are missed or not measured.

.. table:: Targets missed or not measured

   ==========================================  ==============================================================
   Target                                      Measured
   ==========================================  ==============================================================
   Implementation MER of 45 dB                 Met: 60.5 dB in 2K and 61.5 dB in 8K, 64-QAM through a 0 dB
                                               echo at 0.9 Ng, measured at the equalizer against the
                                               transmitted cells (make test, top_2k_64qam_echo and
                                               top_8k_64qam_echo). At 40 dB C/N in AWGN the 2K equalizer MER
                                               is 39.2 dB (top_2k_mer).
   MER readout within 0.3 dB of the model      Met. Readout minus the reference model on the same symbols at
                                               40, 35, 30, 25 and 20 dB C/N: 64-QAM −0.01, −0.05, 0.00,
                                               +0.01 and −0.04 dB in 2K (top_2k_mer) and −0.01, −0.01, 0.00,
                                               0.00 and −0.05 dB in 8K (top_8k_mer). 16-QAM 0.00 dB at 30 dB
                                               (top_2k_mer_16qam) and QPSK 0.00 dB at 25 dB
                                               (top_2k_mer_qpsk), all by make test. The model's frequency
                                               interpolation now follows the estimator datasheet (section
                                               1.5, estimate noise).
   Sensitivity within 0.3 dB of the model      Met. At a post-Viterbi BER of 2·10^-4 in 2K 64-QAM 2/3 guard
                                               1/4 the block and the reference model both cross at 17.20 dB
                                               C/N on the same capture, 0.002 dB apart (make test,
                                               top_2k_sensitivity, verification plan, section 7.2). Both
                                               carry the noise of the specified frequency interpolator, which
                                               costs about 0.3 dB of sensitivity on a flat channel against the
                                               least-squares fit the model used before (16.85 dB on a
                                               capture of the same test), so the agreement does not cover it
                                               (section 1.5, estimate noise). The test runs on one seed, and
                                               the points either side of the crossing hold 162 and 20 block
                                               errors, so each crossing alone is known to about 0.1 dB.
   First packet within 140 symbols             Met: 48.1 to 49.3 symbols at +8.4, −8.4, +0.5 and −7.5
                                               spacings with ±50 ppm at guards 1/4 and 1/32, waiting for all
                                               three loops (make test, top_2k_acq_*, verification plan,
                                               section 7.1).
   Corner cases of the requirements            Echo at exactly the guard length passes. Half a spacing
                                               delivers every packet and meets the lock invariant. At the
                                               Doppler bound no lock comes with all three loops awaited, and
                                               15 of 86 packets are correct, the rest flagged
                                               (top_2k_rayleigh_nyquist, lock reported only). Retune under
                                               traffic (top_2k_retune) and the AGC step in mid-symbol
                                               (top_2k_agc_step) pass.
   Synthesis with 200 ps kept for layout       Missed. make synth gives a worst slack of +82.8 ps with ideal
                                               clocks, in the Farrow trim, and 9 endpoints within 200 ps. By
                                               its own estimate of the layout the clock is met with 6 ps to
                                               spare, in the correlator read of acquisition
                                               (implementation datasheet, section 5.1). An earlier run gave
                                               +11.1 ps in the estimator's interpolator products. No negative
                                               slack remains.
   CI within half an hour                      Missed. In the last clean-clone run of bash .ci/run on 8
                                               cores, lint and make test took 37.3 minutes with the longest
                                               tests started first (134 tests passed, top_2k_budget_flat
                                               failed and has been listed since). make lint, elab, mutants,
                                               formal and coverage on a clean clone of the final tree took
                                               18.3 minutes (19 killed, 12 equivalent, 1 waived, every proof
                                               passed, 42 coverage tests passed), so the whole run takes
                                               about 55 minutes.
   Cover points                                Every cover point of the plan is collected, but the CI run of
                                               make coverage has one top-level test and hits 62 of the 370
                                               bins. 8K, every guard but 1/4, 16-QAM, 64-QAM, rates above
                                               1/2, 5 to 7 MHz, ±100 ppm, FFT overrun, erased symbol, RS
                                               corrections, restarts, relock, retune, FIFO full and drop and
                                               the per-carrier MER bins are at 0 there. No run of make
                                               coverage on every test has been made.
   ==========================================  ==============================================================

1.4 Sign-off steps not complete
-------------------------------

The sign-off steps below have not been run in full.

.. table:: Sign-off steps

   ==========================================  ==============================================================
   Step                                        State
   ==========================================  ==============================================================
   make synth                                  Worst slack +82.8 ps, total negative slack 0 ps, 303,683
                                               cells, with ideal clocks at the slow corner. Paths within 200
                                               ps: the Farrow trim (+83 to +149 ps), the MER decided value
                                               into its products (+108 to +196 ps), the MER reciprocal's
                                               first product (+148 to +173 ps) and the profile centre (+196
                                               ps). Hold and the fast corner are checked only in unit
                                               layouts.
   make pnr                                    Run for cdm_vit and cdm_outer only, before the outer sync
                                               memory grew to 1632 x 9 bits. The other units and the full
                                               design have not been laid out.
   Netlist simulation                          make netlist-reset runs the start from unknown values on the
                                               netlist (implementation datasheet, section 5.3). No
                                               top-level test has run on the netlist. At about 23 ADC samples
                                               per second of wall time, top_2k_qpsk (about 700,000 samples)
                                               would take several hours.
   Single-port memory macros in layout         Only the two-port register-file macro has been through layout.
                                               Its write mask is tied high on the reading that 1 enables a
                                               bit, which no layout run can confirm.
   make coverage                               In CI on the 41 unit tests and top_2k_qpsk_echo only, because
                                               a top-level run takes about five times the simulator's time in
                                               Verilator. On a clean clone of the final tree that set measured
                                               98.9% of lines and 97.3% of branches. The other top-level
                                               tests are not measured.
   ==========================================  ==============================================================

1.5 Weaknesses
--------------

The weaknesses below were found by tests, the reviews or reasoning.

.. table:: Known weaknesses

   ==========================================  ==============================================================
   Item                                        Reason
   ==========================================  ==============================================================
   Paths within 200 ps                         9 endpoints in the last make synth (section 1.4). The worst
                                               path moves from run to run by up to 100 ps, and the
                                               estimator's interpolator products came to +11.1 ps in one run.
                                               The correlator read stage of acquisition holds a lookup, a
                                               compare, two multiplexers and a subtraction, and is the latest
                                               path by the synthesis layout estimate (6 ps to spare). It was
                                               not re-timed.
   Fade hold                                   A pass is judged on the coherence of its pilot products
                                               against a ratio of 0.5. In 8K guard 1/4 at 100 ppm before the
                                               sampling loop settles the ratio averages 0.61 at 5 dB pilot
                                               SNR (trk_signal), and two Rayleigh paths at the Doppler bound
                                               give about one pair of incoherent passes in 1,500 at 30 dB.
                                               Each pair holds the loops and drops o_lock. The timing lock
                                               needs 8 profiles after a fade, so top_2k_fade locks 23 symbols
                                               after the signal returns.
   Loop details                                The sampling lock threshold resets to about 24 ppm at guard
                                               1/4. A carrier ramp that starts under lock faster than
                                               9.6·10^-4 spacings a symbol at guard 1/4 drops lock until the
                                               ramp term has taken it up, and lock can fall once when
                                               acquisition leaves a residual of the opposite sign to a fast
                                               ramp (tracking datasheet, section 7.7). The
                                               timing loop settles anywhere within ±1 sample of the middle.
                                               The first profile after a restart only records the peak.
   Carrier ramp term                           The tracking gain set with the ramp term is lightly damped
                                               (0.33 at guard 1/4) and settles in 138 to 155 symbols, so
                                               trk_loops_8k keeps a mean NCO error of −11.8 LSB against its
                                               16 LSB limit. The term raises the noise gain from error to
                                               word from 0.22 to 0.31 in tracking and from 0.57 to 0.63 in
                                               acquisition. Its accumulator is not readable, and the three
                                               updates it ignores after a start are a fixed constant. The
                                               roots and ramp rates of tracking datasheet section 7.7 come
                                               from the loop equations, not from a make target.
   Extent hold                                 The held edges also keep the aliased images of the profile
                                               at the Doppler bound, where the span reads 592 samples against
                                               the true 251 (top_2k_rayleigh_nyquist). Gathering edges over
                                               TIM_CFG.hold profiles delays the first window move, and so the
                                               first lock, by 14 symbols at the reset value. A path that is in
                                               a fade through all of the gathering is still missed by the
                                               first move, and the step limit of 4 samples a profile then
                                               pulls the window in at 2 samples a symbol. For a 0 dB echo at
                                               0.9·Ng in 8K guard 1/4 the window is 921 samples off, about
                                               460 symbols of pull-in, beyond the TO_LOOP reset of 200
                                               (reasoned, not simulated).
   Integer search at half a spacing            The best-over-second ratio at +0.5 and −7.5 spacings is 2.35
                                               to 2.67 against the limit of 2 in noiseless runs, and it has
                                               not been measured in noise. A failed search restarts through
                                               AGC and costs about 16 symbols. Skipping the first pre-pass
                                               adds about one symbol to every acquisition.
   Tuner AGC dead band                         Once locked, the level is held within half of agc_lock_band
                                               (0.5 dB at reset) by the mean error of 16 windows. A
                                               correction moves the word by that mean, 0.5 to 1 dB at reset,
                                               in one step and inside an FFT window if one runs. Before lock
                                               the tuner word also steps wherever its update falls, and the
                                               update at first lock spoils that symbol (top_2k_budget_flat).
                                               Tuner word updates are not yet confined to the guard as the
                                               in-band gain steps are. The reset gain 0x800 is kept both in
                                               the AGC and in the register reset.
   In-band gain steps                          The block power of the in-band gain is noisy enough in 8K
                                               through a 0 dB echo that a settled gain still steps by a few
                                               hundredths of a dB every few blocks. Steps now fall between
                                               FFT windows, but each biases the channel estimate of the
                                               symbols around it. A window move beyond half the guard would
                                               let a step fall at the start of a window.
   Estimator                                   est_valid rises 7 symbols after the pilot-phase decision,
                                               because pilots received before it are not kept. Team set 3
                                               repeats set 2, because a set wider than Nu/4 misses the −50 dB
                                               budget. Before the first profile an unforced estimator uses
                                               set 3. The centre uses W of the output symbol, so a window
                                               move between profile and symbol offsets it by up to max_step.
   Estimate noise                              With set 0 the estimate carries 0.133 of the cell noise by
                                               the estimator datasheet (−8.76 dB), and make test measured
                                               −8.64 dB (top_2k_chest_noise). On a flat channel the equalized
                                               cells and the MER readout therefore sit 0.54 dB below the MER
                                               of the received signal at every C/N. The reference model now
                                               uses the same interpolator and carries the same loss, so the
                                               0.3 dB agreement does not cover it. A narrower set for short
                                               spans would lower the loss (about 0.25 dB for an extent of
                                               Nu/64, computed for a least-squares design), but INTERP_THR0
                                               resets to 64 samples, wider than Nu/64 in 2K.
   Model extent level                          The reference model measures its extent at 15 dB below the
                                               peak, where TIM_CFG.level resets to 16/256 (12 dB), so near a
                                               threshold on multipath it can choose another set than the
                                               block. It always uses the reset thresholds and the team's
                                               sets, because the capture's sidecar carries no register or
                                               table writes. No top-level test writes them today.
   Impulse-response path                       The 8K read-back SQNR is 57.9 dB, below the 60 dB of the
                                               symbol transform (fft_ir limit 50 dB). A request that finds
                                               the memory busy is dropped with no counter.
   Measurement                                 The per-carrier window reads 0x80000000 while a measurement
                                               runs and after a flush. The per-carrier sum saturates below
                                               10·log10(n/256) dB. A capture of kind 2 stays armed until a
                                               profile arrives, and an 8K capture keeps the first 4096
                                               values. The per-carrier MER has no decision-bias correction,
                                               so a 64-QAM carrier measured over a long window at 20 dB C/N
                                               reads about 0.36 dB high (equalizer datasheet, section 6.4).
   First symbol after a flush                  The demapper erases it, because it is stamped before the pilot
                                               phase is known (demapper datasheet).
   TPS                                         Losing 256 or more symbols without a flush leaves a wrong
                                               frame index until frame sync drops. superframe_sync falls at
                                               any sequence break. A payload that repeats the sync word in
                                               place can give frame sync 24 symbols off with no phase
                                               mismatch (review T8).
   Outer sync                                  Output waits for a second 0xB8 eight packets after the first,
                                               up to about 16 packets plus a group after lock. At low
                                               sync_confirm OUTER_STATUS.sync can rise briefly on data bytes.
   Lock state machine                          A lasting phase mismatch holds LOOP for TO_LOOP symbols
                                               before acquisition restarts, as the interface specifies.
                                               top_2k_need_frame left SYNC 110 symbols after entering it, so
                                               it would also pass with the former TO_SYNC reset of 200.
   Statistics                                  Events count in the window in which their counter changes, so
                                               decoder latency moves packets into the next window. Reading
                                               the STAT registers across a window end mixes two windows. A
                                               counter wrap across a window has not been exercised.
   Survivor memory size                        The Viterbi traceback keeps 512 steps, where the plan named
                                               128, because a 128-step traceback lost BER at rates 5/6 and
                                               7/8.
   Mutant proofs                               Rows 1, 5 and 12 match memories whole, row 19 uses a RAM model
                                               that passes write data only with its enable, and row 27 is
                                               waived as an equivalent bank mapping. Row 11 mutates the
                                               rewritten bank select of the APB slave, since its first line
                                               no longer exists.
   Repeated logic                              The split-coefficient multiply-accumulate of the channel
                                               filter repeats that of the Farrow and could be one shared
                                               module. Mutant rows 1 and 8 name lines in both copies, so such
                                               a module would move their rows with it. The single-port macro
                                               wrapper repeats one instance per macro shape, because a module
                                               name cannot be a parameter.
   MER bias table                              The table assumes Gaussian noise on the equalized cell. 64-QAM
                                               through two paths at 20 dB C/N reads 0.32 dB high in eqm_mer.
                                               The per-carrier MER does not use the table and reads about
                                               0.36 dB high for 64-QAM at 20 dB C/N.
   Estimator noise                             In the noiseless echo case the channel estimate adds about
                                               −60 dB of its own error, the largest remaining numeric
                                               contributor (implementation datasheet, section 6).
   Netlist start from unknown state            The random samples of make netlist-reset never take
                                               acquisition past AGC, so registers beyond it are checked only
                                               for known control outputs.
   Lock invariant checker                      It takes the channel's offset from what each stage declares, so
                                               Rayleigh paths and phase noise count as no offset and a test's
                                               own stage must declare its shift. The offset is read 32
                                               baseband samples ahead of the ADC instant, and the thresholds
                                               follow the transmitted mode and guard. Tests that never lock
                                               (top_2k_phase_noise) do not exercise it.
   Sampling residual while locked              The sampling word stops 0.41 to 0.47 ppm short of a 50 ppm
                                               offset at guard 1/4 and 0.94 to 0.95 ppm short at guard 1/32
                                               in 2K (top_2k_acq_*), and the residual reaches 0.51 ppm in 8K
                                               (top_8k_ppm_*), up to 2% of the invariant threshold.
   Top-level checks by polling                 The lock state and LOOP_STATUS are read over APB a few times a
                                               symbol, so a short state can be missed, and "o_lock falls at
                                               once" is checked per poll.
   Relock late in SYNC                         With need_frame 1 and the reset timeouts, a loop lock dropout
                                               after SYNC window 200 relocks into LOOP with a count above
                                               TO_LOOP, so acquisition restarts on the next window instead of
                                               relocking (design review V5, top_2k_relock_timeout).
   Loop gains                                  Legal gain settings can put a loop pole outside the unit
                                               circle. The stable range of the carrier and sampling loops is
                                               stated and left to firmware. The timing loop with its integral
                                               term on (ki at or below kp) is unstable and not yet stated
                                               (design review V2).
   IF tied to the ADC clock                    The testbench forms the IF as Re{u(n)·j^n} at the ADC
                                               instants, so a sampling offset never moves the carrier. A
                                               tuner with its own oscillator would add p·Nu·10^-6 spacings
                                               for an ADC clock p ppm off (0.82 spacings in 8K at 100 ppm),
                                               which no test exercises.
   ==========================================  ==============================================================
