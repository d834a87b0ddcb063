==============================
Chertsey-DEMOD Known Issues
==============================

1. Open Items
=============

Each line below is a feature not complete, a failing test, a missed or
unmeasured target or a weakness found by a test, a review or by reasoning.
Work may land with them. A release has every feature and no known data
corruption or hang. The failing tests are listed in ``dv/known_failures.txt``
and do not fail ``make test`` or ``make test-long``.

1.1 Features not complete
-------------------------

The features below are built only in part.

.. table:: Features not complete

   ==========================================  ==============================================================
   Feature                                     State
   ==========================================  ==============================================================
   Lock through Doppler                        The carrier and sampling loops take their locked errors from
                                               accumulated pilot sums and hand over to the tracking set
                                               through settling updates, the block reads the Doppler spread
                                               from the pilot coherences (tracking datasheet, sections 6.5
                                               and 7.8), and firmware chooses the lock settings by Doppler
                                               class (interface specification, section 8.7). The Doppler
                                               tests program the class from the set-up or follow the readout.
                                               Lock holds and the flagged packets stay within their limits at
                                               30, 100 and 180 Hz in 2K, in every Doppler readout test and at
                                               10 Hz in 8K, and in two of the three fading draws of the fixed
                                               class at 28 Hz. Fading at 99 Hz in 2K (64-QAM 2/3) and 45 Hz
                                               in 8K (16-QAM) still flags more packets than allowed, from the
                                               bends of the common phase that the estimator's turn leaves
                                               (design review Y19), draw 3 of the fixed class loses carrier
                                               lock on the ramp learned in acquisition (Y28), and the moves
                                               of the tuner word before LOCKED are not described (Y21). The
                                               tracking set of the moderate and high classes has no ramp
                                               term, so it holds a carrier drift of at most about 9·10^-5
                                               spacings per symbol (tracking datasheet, section 7.8). Packets
                                               stay correct or flagged in every run. Lock holds under phase
                                               noise of 2 Hz linewidth (top_2k_lorentz_2hz,
                                               top_8k_lorentz_2hz) and is still withheld at 20 Hz
                                               (top_2k_phase_noise, reported only).
   Staying locked through a new path           The outer decoder keeps its byte phase, packet counter and
                                               Forney contents through missed sync bytes (outer decoder
                                               datasheet, section 3), timing lock from FILL on means that
                                               every path of the latest profile fits the guard span, whose
                                               fall lowers o_lock without a restart (interface specification,
                                               sections 8.2 and 8.4), and the pilot phase is held through
                                               CHEST_CFG.phase_run disagreeing symbols and moved in place
                                               when the run follows one new phase (channel estimator
                                               datasheet, section 4.2). The reading of the profile period by
                                               the correlator's centroid is on at reset and holds its
                                               centroid in the frame of the latest profile (tracking
                                               datasheet, section 6.7), so top_2k_doppler_180 and the reading
                                               sweep settle on the true first path. top_2k_sfn_on and
                                               top_8k_sfn_on lose no packet, flag their 29 and 86 only within
                                               12 symbols of the switch and raise o_lock within the bound of
                                               the interface specification (section 8.4), 4.09 symbols after
                                               it fell. The path switch checks still fail on the points
                                               listed in section 1.2: some flagged packets fall later than 12
                                               symbols after the switch (6 in top_2k_sfn_off, 73 in
                                               top_2k_echo_ng_on, 139 in top_8k_echo_ng_on), and in 8K a
                                               removed symbol costs 12 symbols of wrong bits, though no
                                               packet leaves unflagged and wrong.
   MER readout against the true MER            The readouts remove the decision bias of each CSI class and the
                                               estimate noise of the active set (equalizer datasheet,
                                               sections 6.8 and 6.9). Through the 0 dB echo at 0.9·Ng in 2K
                                               MER_AVERAGE reads 0.06 to 0.20 dB below the true MER from 40
                                               to 20 dB C/N and NOISE_VAR as much above the channel's noise
                                               (top_2k_true_mer_echo). The model's readout of the same scheme
                                               lies within 0.06 dB of the block at every point, so the
                                               residual belongs to the scheme. Its largest part comes from
                                               class 0, whose cells span a wide range of SNR. On the flat
                                               channel the readouts are within 0.06 dB in 2K and 0.04 dB in
                                               8K (top_2k_true_mer, top_8k_true_mer).
                                               In 8K through the echo the points from 35 to 20 dB C/N read
                                               −0.22 to +0.01 dB, and the 40 dB point is listed under
                                               failing tests.
   ==========================================  ==============================================================

1.2 Failing tests
-----------------

The tests below failed in the run of make test-long on this tree, which ran
every long-tier test (section 1.4).

.. table:: Failing tests

   ==========================================  ==============================================================
   Test                                        Reason
   ==========================================  ==============================================================
   top_8k_doppler_45                           Moderate class from the set-up. Lock held 150.0 symbols from
                                               symbol 56.1, but 14 of 1,114 packets of the locked period are
                                               flagged (1.26 %, limit 1 % in 16-QAM) and 895 decoded bits are
                                               wrong where the model on the same capture has 2 (limit 22.2),
                                               from the bends of the common phase that remain (design review
                                               Y19).
   top_2k_rayleigh_99_moderate                 Lock from symbol 55.1 held 300.1 symbols, but 27 of 1,112
                                               packets of the locked period are flagged (2.43 %, limit 2 %,
                                               the model 19), with 5,917 of 1,815,360 decoded bits wrong
                                               where the model has 5,267 (limit 10,552.2), and 54 of 1,217
                                               packets are flagged over the run, some before first lock
                                               (design review Y19, Y21).
   top_2k_rayleigh_28_fixed@seed3              Fixed class on fading draw 3. The carrier ramp learned during
                                               acquisition stays in the loop at first lock, the carrier
                                               residual reaches 0.0402 spacings against 0.025 and o_lock
                                               falls 9.95 symbols after its rise at symbol 44.8 against 300
                                               held, with 64 packets and none flagged (design review Y28).
   top_2k_echo_ng_on                           No packet missing and o_lock low 4.10 symbols, rising in the
                                               last clock that the bound of the lock output allows, but 73 of
                                               129 flagged packets fall later than 12 symbols after the
                                               switch. The model decoding an earlier capture of this test at
                                               windows free of ISI flags 126 of 126 packets, because the echo
                                               at exactly Nu/4 nulls every fourth carrier (design review
                                               Y12).
   top_8k_echo_ng_on                           No packet missing and o_lock low 4.10 symbols, rising in the
                                               last clock that the bound of the lock output allows, but 139
                                               of 314 flagged packets fall later than 12 symbols after the
                                               switch. The model decoding an earlier capture of this test at
                                               windows free of ISI flags 142 of 185 packets (design review
                                               Y12).
   top_2k_sfn_off                              O_lock stays high and no packet is missing, but 6 of the 25
                                               flagged packets fall later than 12 symbols after the switch-
                                               off. They are codewords lying wholly in the 5 symbols before
                                               the switch, whose time interpolation takes pilots from after
                                               it (design review Y13).
   top_8k_symbol_removed                       The pilot phase moves in place and is never lost, o_lock is
                                               low 6.00 symbols, 20 packets are missing (limit 21), all
                                               carried by the removed symbol, and none leaves unflagged and
                                               wrong, but the decoded bits are right again only 12.00 symbols
                                               after the removal, so 157 codewords after those of the removed
                                               symbol are not correct against the test's count of 23 from the
                                               removal, and 4 codewords from packet 0 + 17 of the new phase
                                               on (packet 0 is codeword 1451) are not correct against the
                                               outer decoder datasheet's bound of 17 (design review Y14,
                                               Y31).
   top_8k_64qam_echo_floor                     Equalizer MER 61.196 dB against the earlier 61.5 dB, worst
                                               symbol 59.80 dB. The estimate error of top_8k_budget_held on
                                               the same channel is what its interpolator sets give, with no
                                               gain step left in it, and the rest of the 0.30 dB was not
                                               found.
   ==========================================  ==============================================================

1.3 Targets
-----------

The customer targets and sign-off aims below are missed, or met only in part.

.. table:: Targets

   ==========================================  ==============================================================
   Target                                      Measured
   ==========================================  ==============================================================
   Implementation MER of 45 dB                 Met. 8K 64-QAM through a 0 dB echo at 0.9 Ng, measured at the
                                               equalizer against the transmitted cells, gives 61.196 dB on
                                               this tree (make test-long, top_8k_64qam_echo_floor, worst
                                               symbol 59.80 dB), against 61.239 dB on the tree before the
                                               estimator turned its pilots by the bend of the common phase,
                                               54.73 dB before the gains were held after fill and 61.5 dB
                                               before the tuner word was confined to the guard, so the
                                               earlier figure is missed by 0.30 dB. The 0.26 dB of the tree
                                               before was left after two attempts, and the further 0.04 dB of
                                               this tree was not traced. In 2K the same channel gives 60.907
                                               dB (top_2k_64qam_echo_floor), which meets its earlier figure
                                               again. Before the hold the in-band gain stepped three times by
                                               about 0.065 dB in the 16 measured symbols, and each step
                                               biased the time interpolation of the symbols around it. The
                                               second attempt split the error of top_8k_budget_held (make
                                               test-long, equalized MER 61.22 dB, channel-estimate line
                                               −59.44 dB against its limit of −49.6 dB, −50.5 dB before the
                                               hold and −53.3 dB before the gating) off-line from its
                                               boundary dump, with each figure below taken against a unit
                                               path. The cells at the estimator carry −60.55 dB of noise. The
                                               estimate adds −65.8 dB that varies from symbol to symbol,
                                               close to the Nu/4 set's noise gain (0.356) on that cell noise,
                                               and a static error of −64.4 dB in mid-band. The quantized taps
                                               of that set, applied to the measured channel at the centre the
                                               block used, predict −65.7 dB of it, and the rest matches the
                                               noise of the reference. The band edges add the error given in
                                               section 1.5. The gain of the estimate against the channel
                                               stays within 0.99990 to 0.99994 on all 19 symbols, so no step
                                               reached the estimator and the held-step scaling passed the
                                               pilots unchanged. The rest of the estimate line is the front
                                               end's own response against the ideal two-path channel (−61.9
                                               dB), which the estimate follows and the equalizer removes. The
                                               decision bias gains of the CSI classes act on the readouts
                                               only, not on this figure. None of these parts depends on when
                                               the tuner word moves, so the last 0.26 dB was not found in the
                                               estimator or the equalizer. By the same split, a design ridge
                                               of 10^-7 for the Nu/4 set would lower the estimate error by
                                               about 0.4 dB and raise the MER by about 0.15 dB. That change
                                               was not made, because it alters the table set of every test.
   MER readout within 0.3 dB of the model      Met where run. The reference model carries the same estimate
                                               noise correction. Readout minus model at 40, 35, 30, 25 and 20
                                               dB C/N: 64-QAM −0.01, −0.04, 0.00, +0.01 and −0.07 dB in 2K
                                               (top_2k_mer, make test). top_8k_mer, top_2k_mer_16qam and
                                               top_2k_mer_qpsk pass in make test-long and make test.
   Sensitivity within 0.3 dB of the model      Met. At a post-Viterbi BER of 2·10^-4 in 2K 64-QAM 2/3 guard
                                               1/4 the block crosses at 17.043 dB C/N and the reference model
                                               at 17.056 dB on the same capture, −0.013 dB apart (make
                                               test-long, top_2k_sensitivity, five points from 16.2 to 17.8
                                               dB of 290,304 bits each, 75 and 7 block errors at the points
                                               either side of the crossing). Both carry the estimate noise of
                                               the Nu/32 set now chosen on a flat channel. The test runs on
                                               one seed, so each crossing alone is known to about 0.1 dB.
   First packet within 140 symbols             Met: 48.1 to 49.3 symbols at +8.4, −8.4, +0.5 and −7.5
                                               spacings with ±50 ppm at guards 1/4 and 1/32, waiting for all
                                               three loops (make test-long, top_2k_acq_*). top_2k_acq_m84
                                               runs in CI. top_2k_acq_echo_461_start now gives its first
                                               correct packet at symbol 55.2, where it gave 74.8 before the
                                               reading check held its centroid through window jumps.
   Corner cases of the requirements            Echo at exactly the guard length passes. Half a spacing
                                               delivers every packet and meets the lock invariant. At the
                                               Doppler bound no lock comes with all three loops awaited, the
                                               block does not hang and no packet is wrong
                                               (top_2k_rayleigh_nyquist, lock reported only). Retune under
                                               traffic (top_2k_retune) and the AGC step in mid-symbol
                                               (top_2k_agc_step) pass.
   CI within half an hour on 8 cores and 100   Met on two cores. bash .ci/run passed in a clean clone of this
   minutes on 2                                tree with an empty HOME, held to two cores (taskset) on a
                                               machine that ran the long tier and the layouts on its other
                                               cores, in 81.3 minutes of wall time: lint 0.2, test 20.2, elab
                                               0.0, mutants 26.1, formal 1.2 and coverage 33.3 minutes,
                                               within the 100 minutes required and near the 80 aimed for. It
                                               was not run on eight cores on this tree. The proof of mutant
                                               row 38 takes about 9 minutes of one core. Every new top-level
                                               test is in the long tier.
   Coverage of every test and every cover      Not met. make coverage on the CI list of this tree measured
   point                                       98.8 % of lines (9,480 of 9,595) and 96.9 % of branches (4,327
                                               of 4,467) after the waivers, with 54 tests passed, and hits 99
                                               of the 412 cover bins. A run of make coverage-full over every
                                               test needs about 15 hours of CPU. The last run made, on an
                                               earlier tree, was stopped after 50 of its 138 tests (99.0 % of
                                               lines, 97.5 % of branches, 146 of 385 bins). The bins still at
                                               0 are not yet listed one by one with their reasons (coverage
                                               document, section 3.2).
   Mutants                                     Met. The table holds 121 rows. Rows 31, 82 and 83 left it
                                               because their lines are gone, rows 106 and 107 when the
                                               estimator's common-phase turn they were drawn over was taken
                                               back, and row 115 when the re-acquisition wait moved into a
                                               module of its own. Rows 116 to 127 were drawn over the lines
                                               changed on this tree and committed before they ran. make
                                               mutants in the clean-clone run of bash .ci/run on this tree,
                                               held to two cores, killed 96 rows, proved 23 equivalent and
                                               waived 2 (rows 27 and 118), so the waiver limit of two is used
                                               up (verification plan, section 6). Row 38 is now proved and
                                               row 118 is waived with its reason: it survives trk_profile and
                                               was not proved equivalent. The proof of row 108 assumes the
                                               tap and move gaps that the tracking datasheet states, and
                                               nothing checks those gaps in simulation.
   ==========================================  ==============================================================

1.4 Sign-off steps not complete
-------------------------------

The sign-off steps below have not been run in full.

.. table:: Sign-off steps

   ==========================================  ==============================================================
   Step                                        State
   ==========================================  ==============================================================
   make pnr                                    Passed on RTL equal to this tree's for every unit
                                               (implementation datasheet, section 5.2). cdm_trk, cdm_chest
                                               and cdm_acq were laid out again on this tree (worst setup
                                               slack +169.0 ps, cdm_trk at WC, worst hold +8.6 ps, cdm_trk at
                                               BC). The full design is laid out only unit by unit, so paths
                                               between units are timed by make synth alone, with ideal clocks
                                               (+129.1 ps worst slack, eight endpoints within the 200 ps kept
                                               for layout, none of them in logic changed on this tree,
                                               implementation datasheet, section 5.1). No KLayout DRC or LVS
                                               was run.
   Netlist simulation                          make netlist-reset passed both cases on the netlist of this
                                               tree's RTL (implementation datasheet, section 5.3). make
                                               netlist-top (top_2k_qpsk on the netlist of make synth) was not
                                               run on this tree. Its last run was stopped after 5,625 s at
                                               500,000 clocks, about 90 clocks a second, where the test needs
                                               about 6.85 million clocks (about 21 hours). The netlist bench
                                               leaves out the monitors that read nets inside the block.
   Long tier on this tree                      make test-long (seed 1) ran every one of the 132 long-tier
                                               tests on the RTL and testbench of commit ef2751d, whose RTL
                                               and top-level testbench are this tree's (after it only the
                                               estimator's unit testbench, design review Y30, the mutant
                                               table and its proofs changed, and they ran in the CI run), 140
                                               runs with the seeds and random starts, with six jobs in 121
                                               minutes on a machine shared with the CI run held to two cores
                                               and the layouts. 132 passed and 8 failed. Seven of the
                                               failures were listed in section 1.2 before the run, and
                                               top_2k_rayleigh_28_fixed@seed3, the fading draw added on this
                                               tree, failed as its trial had shown. Six tests listed before
                                               the run passed: top_2k_doppler_180,
                                               top_2k_doppler_readout_100, top_2k_doppler_readout_180,
                                               top_8k_doppler_readout, top_2k_rayleigh_28_fixed@seed7 and
                                               top_2k_64qam_echo_floor. The CI tier, make mutants, make
                                               formal and make coverage passed in a clean-clone run of bash
                                               .ci/run on this tree held to two cores, and only documents,
                                               the known failures and the test times changed after it.
   Register-file write mask                    The mask is tied high on the reading that 1 enables a bit. The
                                               PDK's Liberty file declares wmask_in with the same write group
                                               as the data and no function attribute, and the LEF gives only
                                               pin shapes, so no file settles the polarity (implementation
                                               datasheet, section 3.3).
   ==========================================  ==============================================================

1.5 Weaknesses
--------------

The weaknesses below were found by tests, the reviews or reasoning.

.. table:: Known weaknesses

   ==========================================  ==============================================================
   Item                                        Reason
   ==========================================  ==============================================================
   Lock threshold and invariant                The carrier lock threshold now resets to 1024, twice its
                                               former value, and the lock invariant allows 20 symbol periods
                                               where it allowed 6, to match the locked detector filter
                                               (interface specification, section 8.6). At reset the carrier
                                               invariant threshold is therefore 0.025 spacings at guard 1/4
                                               where it was 0.0125, and a carrier step must be above about
                                               0.031 spacings to clear lock in 8K guard 1/32
                                               (top_8k_carrier_step now steps 0.035 spacings).
   Hold after lock                             Every test now runs N + 4 symbol periods after each rise of
                                               o_lock (testbench, section 4.8). The packet rate in the hold
                                               is counted from the first packet inside it, because the outer
                                               decoder may start its output after the Forney fill, so a
                                               stream that starts late after lock is not bounded by the
                                               hold. N is taken at the rise, and a later write of CAR_DET or
                                               SAM_DET does not change the hold in progress.
   Doppler class after first lock              At the reset DOPPLER_CFG.avg_log2 of 8 the readout is valid
                                               only after 256 symbols of pilot sums, so firmware that follows
                                               the class (interface specification, section 8.7) runs the
                                               first 200 or more symbols after first lock in the fixed class,
                                               which holds up to 30 Hz in 2K and 7.5 Hz in 8K. The holds of
                                               300 symbols from first lock at 100 and 180 Hz in 2K and 150
                                               symbols at 45 Hz in 8K (top_2k_rayleigh_100,
                                               top_2k_doppler_180, top_8k_doppler_45) then depend on the
                                               fixed class holding well past its range, and the class
                                               followed in top_2k_rayleigh_nyquist never changes within its
                                               run. Found by reasoning.
   Mode tests end near first lock              Most mode, guard, rate and bandwidth tests stop once their
                                               packet count is reached, within about half a symbol of the
                                               rise of o_lock, because packets flow about 12 symbols before
                                               lock when all three loops are awaited. The lock invariant can
                                               hardly fail in them. A hold after lock in the shared test
                                               class would fix it.
   Unit synthesis paths from ports             The FFT window magnitude stage in cdm_fft still holds the
                                               absolute values, a compare and an add. In unit synthesis
                                               i_timing_valid of cdm_trk reaches the window generator's
                                               ahead_r through a 32-bit subtraction with no input register
                                               and missed by 132.7 ps against the port delay, and i_sam_det
                                               reaches the error candidates of cdm_trk and missed by 101.9
                                               ps, though both met after layout. The half-band product of
                                               cdm_fe missed by 35.4 ps in unit synthesis and met after
                                               layout. The full design has no endpoint within 200 ps.
   Fade hold                                   A pass is judged on the coherence of its pilot products
                                               against a ratio of 0.5. In 8K guard 1/4 at 100 ppm before the
                                               sampling loop settles the ratio averages 0.61 at 5 dB pilot
                                               SNR (trk_signal), and two Rayleigh paths at the Doppler bound
                                               give about one pair of incoherent passes in 1,500 at 30 dB.
                                               Each pair holds the loops and drops o_lock. top_2k_fade
                                               relocks 27 symbols after the signal returns.
   Loop details                                The sampling lock threshold resets to about 24 ppm at guard
                                               1/4. A carrier ramp that starts under lock faster than
                                               8.3·10^-4 spacings a symbol at guard 1/4 drops lock until the
                                               ramp term has taken it up (tracking datasheet, section 7.7).
                                               Under Doppler the first lock can come while the acquisition
                                               gains are following the channel's wander. The timing lock now
                                               means that the window holds every measured path, not that it
                                               is centred within a sample. The first profile after a restart
                                               only records the peak.
   True-MER noise level                        cdm_true_mer_test converts NOISE_VAR with the mean \|H\|^2 of
                                               the last eight estimated symbols that the boundary monitor
                                               keeps, not of the four symbols of the readout itself. A gain
                                               step between them misreads the noise by the step. On a trial
                                               merge of the gain hold change top_2k_true_mer_echo6 read that
                                               mean as 0.25, 0.62 and 0.063 of a unit channel at 30, 25 and
                                               20 dB C/N, and NOISE_VAR 3.97 dB low at 25 dB, while
                                               MER_AVERAGE was within 0.05 dB of the true MER at every point.
   Carrier ramp term                           With the narrow tracking set the carrier loop has damping 0.53
                                               and settles in about 226 symbols at guard 1/4, so trk_loops
                                               and trk_fade run longer. The ramp term skips three updates
                                               after a start and after the detector clears lock, a fixed
                                               constant. Its accumulator is not readable. The CAR_LOCK
                                               threshold and count are a compromise among top_2k_lock_wait,
                                               drift and Doppler. The roots and ramp rates of tracking
                                               datasheet section 7.7 come from the loop equations, not from a
                                               make target.
   Extent hold                                 The held edges also keep the aliased images of the profile at
                                               the Doppler bound, where the span reads 592 samples against
                                               the true 251 (top_2k_rayleigh_nyquist). Gathering edges over
                                               TIM_CFG.hold profiles delays the first window move, and so the
                                               first lock, by 14 symbols at the reset value.
   Acquisition through an echo at 460 samples  Found by a probe: 2K 64-QAM 2/3 at 30 dB C/N with a 0 dB echo
                                               at 460 samples never acquires, every integer search failing (9
                                               restarts in 150 symbols), where the echo tests at 461 samples
                                               pass. Not investigated.
   Integer search at half a spacing            The best-over-second ratio at +0.5 and −7.5 spacings is 2.35
                                               to 2.67 against the limit of 2 in noiseless runs, and it has
                                               not been measured in noise. A failed search restarts through
                                               AGC and costs about 16 symbols. Skipping the first pre-pass
                                               adds about one symbol to every acquisition.
   Tuner AGC word in the guard                 Once the window generator runs, tuner words are given only
                                               between FFT windows. The gap assumes a fixed delay of 19
                                               baseband samples from the word to the FFT input, that is a
                                               tuner that applies a new word from the next ADC sample, and
                                               the correction of the waiting step assumes exactly 1/16 dB per
                                               LSB. The fe_agc unit test ties the window start low. fe_hold
                                               runs the gated word with window starts, but only after fill.
                                               Once locked, the level is held within half of agc_lock_band
                                               (0.5 dB at reset), and after fill within GAIN_HOLD.tuner_band.
   In-band gain steps                          After FILL the in-band gain steps only outside
                                               GAIN_HOLD.bb_band, and each held step travels in the
                                               descriptor so that the estimator scales the pilots around it.
                                               Steps made before FILL, while the loop still settles, are not
                                               described, so the first estimates may carry their bias until
                                               FILL has passed. Held steps keep 8 windows apart, so a
                                               correction can wait up to 8 symbols. A level change inside a
                                               block is partly measured by it, and a second step can follow
                                               (fe_hold). A window move beyond half the guard would let a
                                               step fall at the start of a window.
   Tuner word after fill                       A tuner change is described at its nominal size, and the in-
                                               band gain takes out what it leaves 8 windows later, so a tuner
                                               whose true step differs from the word leaves that difference
                                               undescribed for up to 8 symbols. The symbol after the change
                                               is now decoded, not erased (design review, finding Y1), which
                                               relies on the tuner applying a new word by the next ADC
                                               sample, so that its step falls in the guard. A tuner that
                                               applies the word later puts its step inside a window, and no
                                               check would see it. The fe_hold check that every tuner word
                                               after the fill falls in the gap sees only one tuner change, at
                                               the first sample of the gap. A level change larger than 6 dB
                                               needs two tuner moves 8 windows apart.
   Level steps after fill                      Level steps of 6 dB after fill (top_2k_agc_step, 2K QPSK 1/2,
                                               30 dB C/N, the level 6 dB down in symbol 74 and back up in
                                               symbol 104). Before the symbol after a tuner change was
                                               decoded, each change erased one symbol and left 24 of 79
                                               packets flagged, and the MER of the symbols 8 to 23 after each
                                               step dipped 3.07 and 4.04 dB below its level before the step,
                                               against 1 dB allowed. In a copy of this tree with a per-symbol
                                               monitor added, 79 packets were delivered with none flagged and
                                               the MER stayed within 0.3 dB after both steps. The dip seen
                                               earlier was not traced.
   Estimator                                   est_valid rises 7 symbols after the pilot-phase decision,
                                               because pilots received before it are not kept. The sets are
                                               now Nu/32, Nu/16, Nu/8 and Nu/4. Set 0 depends on the extent
                                               level: a path 12 dB down at 64 samples leaves −32 dB of
                                               interpolation error with set 0, against −77 dB with set 1
                                               (firmware can lower TIM_CFG.level or set thr0 to 0). The Nu/4
                                               set gives the first carriers estimates with 4.3 times the cell
                                               noise. Before the first profile an unforced estimator uses set
                                               3.
   Estimate noise correction                   The correction removes the estimate noise of the active set,
                                               computed for the programmed mode (2K and 8K differ by up to
                                               0.027 dB, and the testbench firmware loads only the configured
                                               mode, so a retune to the other mode is off by that much). It
                                               does not remove estimation bias (interpolation error, paths
                                               outside the set's extent, Doppler, gain or window steps), and
                                               a set change inside an averaging window is not handled
                                               exactly. Band-edge carriers read up to 0.40 dB low with sets 0
                                               and 1 and 5.95 dB with set 3. NOISE_VAR is updated two clocks
                                               later than before, and the datasheet gives no figure for its
                                               latency.
   Model extent level                          The reference model measures its extent at 15 dB below the
                                               peak, where TIM_CFG.level resets to 16/256 (12 dB), so near a
                                               threshold on multipath it can choose another set than the
                                               block. It always uses the reset thresholds (now 32, 64 and
                                               256) and the team's sets, because the capture's sidecar
                                               carries no register or table writes.
   True MER in the model                       The true MER assumes static echoes beside a unit main path.
                                               The sidecar records no main-path gain, switched paths or
                                               Rayleigh paths, so the lock-hold tests have no reference model
                                               check. Through the echo the true MER sits about 2.6 dB above
                                               the nominal C/N, because the testbench's C/N is not referred
                                               to the power after the echo. The per-carrier limit of
                                               top_2k_true_carrier_mer is checked on means over carrier
                                               groups, not on each carrier, because over 256 symbols even the
                                               model's readout misses 0.3 dB on about 5 % of carriers.
   Impulse-response drops                      The 8K read-back SQNR is 57.9 dB, below the 60 dB of the
                                               symbol transform (fft_ir limit 50 dB). IR_DROPS counts
                                               requests that find the memory busy, but by the FFT schedule no
                                               request at the tightest rate can find it busy, so
                                               top_8k_ir_drops reads 0 and only the unit test fft_ir, with an
                                               injected request, moves the counter.
   Measurement                                 The per-carrier window reads 0x80000000 while a measurement
                                               runs and after a flush. The per-carrier sum saturates below
                                               10·log10(n/256) dB. A capture of kind 2 stays armed until a
                                               profile arrives, and an 8K capture keeps the first 4096
                                               values. Because the decision bias is not linear in the raw
                                               MER, short per-carrier windows keep part of it.
   MER bias table                              The class gains assume Gaussian noise on the equalized cells of
                                               a class, which the estimate term does not give for 16-QAM and
                                               64-QAM, and class 0 holds every cell more than 20.6 dB below
                                               the mean. Through a notched channel the averaged readout is
                                               about 0.15 dB low from 25 to 40 dB C/N (eqm_class). The
                                               per-carrier MER keeps the single table at its own raw MER.
   First symbol after a flush                  The demapper erases it, because it is stamped before the pilot
                                               phase is known (demapper datasheet).
   TPS                                         Losing 256 or more symbols without a flush leaves a wrong
                                               frame index until frame sync drops. superframe_sync falls at
                                               any sequence break. A payload that repeats the sync word in
                                               place can give frame sync 24 symbols off with no phase
                                               mismatch (review T8).
   Outer sync                                  Codewords of doubtful group phase leave flagged (outer decoder
                                               datasheet, section 3.6). While sync is held through missed
                                               sync bytes, a codeword that the RS decoder takes as correct
                                               but whose first byte is not the sync byte the counter expects
                                               is flagged, and so are the codewords after it until a correct
                                               0xB8 starts a group; and codewords leave flagged once a 0xB8
                                               off the kept group start and a 0x47 on it show that the group
                                               phase has moved under the kept bit position. This removed the
                                               known data corruption of the held outer sync:
                                               top_2k_signal_loss, whose 3 RS-correct codewords of the lost
                                               signal left unflagged (design review Y9), now passes with 55
                                               of 131 packets flagged, and top_8k_symbol_removed, which let 8
                                               packets of a slip leave unflagged and wrong (design review
                                               Y6), delivers none. After a loss of signal that keeps the bit
                                               position, up to 7 correct codewords before the first group
                                               start also leave flagged.
                                               Output waits for a second 0xB8 eight packets after the first,
                                               up to about 16 packets plus a group after lock. At low
                                               sync_confirm OUTER_STATUS.sync can rise briefly on data bytes.
                                               The hold counts misses in a row, so a random expected byte,
                                               one in 256, restarts it and a dead phase lasts about 1,640
                                               packets on average rather than 4·sync_hold. Confirmations of
                                               another phase are cleared only when sync is gained or moved.
                                               The restart marks were checked by reading the RTL, not by a
                                               test of each cause. After a slip the codewords that straddle
                                               it or the move to the new phase, and those of the new phase
                                               before the move, leave flagged (outer decoder datasheet,
                                               section 3.4).
   Lock state machine                          A lasting phase mismatch holds LOOP for TO_LOOP symbols before
                                               acquisition restarts, as the interface specifies. A relock
                                               that begins in SYNC counts its step afresh, and a state that
                                               keeps cycling restarts once the largest of TO_LOOP, TO_FILL
                                               and TO_SYNC has passed. LOCKED now keeps o_lock low while the
                                               latest profile does not fit the guard span and has no timeout
                                               of its own, so a channel wider than the guard whose outer code
                                               still holds stays in LOCKED with o_lock low until outer sync
                                               is lost. ctrl_lock ran on seed 1 only.
   Statistics                                  Events count in the window in which their counter changes, so
                                               decoder latency moves packets into the next window. Reading
                                               the STAT registers across a window end mixes two windows. A
                                               counter wrap across a window has not been exercised.
   Survivor memory size                        The Viterbi traceback keeps 512 steps, where the plan named
                                               128, because a 128-step traceback lost BER at rates 5/6 and
                                               7/8.
   Mutant proofs                               Rows 1, 5 and 12 match memories whole, row 19 uses a RAM model
                                               that passes write data only with its enable, and row 27 is
                                               waived as an equivalent bank mapping. Row 38 is proved under a
                                               model that passes the done strobe only in the transform state,
                                               as cdm_fft drives it. Row 118 is waived: it survives
                                               trk_profile, can change the fit only after a move of the
                                               reading check, and bounded searches with the check's offsets
                                               found no trace, but it is not proved. Row 123 is proved with
                                               the arrays kept as registers, because memory inference would
                                               wrap the write past the array. Row 108 assumes the tap and
                                               move gaps of the tracking datasheet, which nothing checks in
                                               simulation. Row 11 mutates the rewritten bank select of the
                                               APB slave, since its first line no longer exists.
   Proofs                                      The lock state machine proof reads state_r, clock_count_r and
                                               tick_count_r by name. The FFT proof cuts out the engine,
                                               read-out and impulse-response block and assumes their
                                               contracts, and the deinterleaver proof assumes cells at least
                                               2 clocks apart. No proof claims that a symbol is eventually
                                               transformed, that every cell is read exactly once or which
                                               lock state follows which. The APB watchdog task ran into its
                                               270 s limit once on a loaded machine, after 34 s of CPU.
   Repeated logic                              The split-coefficient multiply-accumulate of the channel
                                               filter repeats that of the Farrow and could be one shared
                                               module. The single-port macro wrapper repeats one instance per
                                               macro shape, because a module name cannot be a parameter. The
                                               echo and Rayleigh stages of the testbench channel each carry
                                               the same switch_path function.
   Estimator noise                             In the noiseless echo case the channel estimate adds about −60
                                               dB of its own error, the largest remaining numeric contributor
                                               (implementation datasheet, section 6).
   Netlist start from unknown state            The signal of make netlist-reset sits on the AGC target, so no
                                               tuner word is given and that path is not exercised, and the
                                               run ends in CP_SEARCH.
   Lock invariant checker                      It takes the channel's offset from what each stage declares,
                                               so Rayleigh paths and phase noise count as no offset and a
                                               test's own stage must declare its shift. The offset is read 32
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
   Loop gains                                  Legal gain settings can put a loop pole outside the unit
                                               circle. The stable range of the carrier and sampling loops is
                                               stated and left to firmware. The timing loop with its integral
                                               term on (ki at or below kp) is unstable and not yet stated
                                               (design review V2).
   IF tied to the ADC clock                    The testbench channel now has a tuner on its own oscillator
                                               (top_8k_tuner_p100, top_8k_tuner_m100). Every other test still
                                               forms the IF at the ADC instants, so a sampling offset never
                                               moves the carrier there.
   Estimate at the band edges                  The 16 taps of a carrier near either band edge all lie on one
                                               side of it, and with the Nu/4 set the interpolation is poor
                                               there. In top_8k_budget_held (0 dB echo at 0.9 Ng) the static
                                               estimate error of the outer 24 carriers on each side is −49.3
                                               dB against the channel that the cells carry, and −37.7 and
                                               −37.4 dB on carriers 1 and 6815, whose taps have a noise gain
                                               of 11 and sum to 1.013. The interpolation of the quantized
                                               taps on the measured channel predicts −50.2 dB over those
                                               carriers. The data cells of the outer 30 carriers on each side
                                               hold 7.5 % of the equalized error of the run, and the MER of
                                               the other cells is 61.52 dB against 61.22 dB for all. Designs
                                               with ridges from 10^-10 to 10^-3 leave the edge error within
                                               0.5 dB or make it worse, so a remedy needs more taps or
                                               another rule at the edges. The split was made off-line from
                                               the boundary dump of make test-long.
   Lock under Rayleigh fading                  The erasure of the symbol after each tuner change caused the
                                               flagged bursts of top_2k_rayleigh_100 and is removed (design
                                               review Y1): 604 packets with none flagged and no decoded bit
                                               wrong in the run of that change. The estimator holds its
                                               extent, so its interpolator set does not narrow onto the
                                               second path while the first fades (Y2, channel estimator
                                               datasheet, section 4.8). top_2k_rayleigh_30_hold flags none of
                                               1,112 packets of the locked period and top_8k_rayleigh_10_hold
                                               none of 2,228, with no decoded bit wrong in either. The window
                                               no longer walks while a path fades, and over symbols 98 to 113
                                               of top_2k_rayleigh_30_hold the block's equalized MER averages
                                               26.8 dB against the model's 26.4 dB on the same windows (Y3).
                                               The outer decoder no longer excuses misses next to erased
                                               pairs, because sync is kept through misses (design review
                                               X3), and it still fails a codeword with more than 8 bytes
                                               from erased bits.
   First path read as a post-echo              The read range cannot tell a first path from a post-echo P
                                               later than it when the first path is below the level on every
                                               profile that the extent hold gathers after a restart, or when
                                               acquisition has placed the window with the first path ahead of
                                               the guard. The reading check by the correlator's centroid
                                               (tracking datasheet, section 6.7) is built for this and is on
                                               at reset. With it, top_2k_acq_echo_461_start reads the right
                                               spread from symbol 64.6 (EXTENT.span 462 after 223) and locks
                                               at symbol 74.8 with no packet flagged,
                                               top_8k_acq_echo_1843_start_a locks at 8K symbol 55.7 with
                                               EXTENT.span 1844, and top_2k_nyquist_then_static locks with
                                               EXTENT.span 251 on its fading draws 1 and 6. Draw 6 is the one
                                               of 16 with which the block did not lock with the check off
                                               (SYNC at symbol 140.5, EXTENT.span 433). The 8K start tests
                                               passed with the check off too, so they do not show the 8K
                                               fault of a span of 889.
                                               The check also moved the anchor in top_2k_doppler_180 and the
                                               trk_reading sweep.
   House rules in recent units                 A read of cdm_ctrl_gain, cdm_fe_gain and cdm_trk_anchor
                                               against the house rules found bare widths and bit-slice
                                               fields where named widths and a packed struct belong, the
                                               GAIN_HOLD offsets kept in cdm_ctrl_gain instead of the control
                                               package, an unnamed unity shift of 14 in cdm_fe_gain, which at
                                               601 lines has reached the split limit (its held-step datapath
                                               would form a module of its own), and an o_valid of
                                               cdm_trk_anchor that rises one clock before o_start carries the
                                               anchor and is left unconnected. None changes behaviour, and
                                               none was fixed.
   Shared arithmetic                           The split-byte complex multiply-accumulate of cdm_fe_chanfilt
                                               and cdm_fe_farrow, the normalize shifts of cdm_trk_dop and
                                               cdm_trk_err, and the leading-one search of cdm_eqm_class and
                                               cdm_fe_gain are written twice each, and the four macro models
                                               share their first 30 lines. Each could become one module or
                                               package function. In the model, the carrier offset correction
                                               of the capture is written twice, in dv/model/rx.py and in the
                                               Doppler readout reference (dv/model/doppler_readout.py),
                                               because rx.py feeds the long-tier checks and was left
                                               unchanged.
   Anchor assertion under Doppler              The assertion of cdm_trk_anchor that the anchor is kept
                                               without a restart fired at the Doppler bound on an earlier
                                               tree. Its form then was disabled by the reset or the clear,
                                               which is not sampled, so the clock after a restart that had
                                               emptied the anchor was still checked and the restart read as a
                                               loss. The assertion was wrong and the anchor logic right (by
                                               reasoning, the old form was not rerun). The present form
                                               checks only clocks without a reset or clear, and
                                               top_2k_rayleigh_nyquist no longer fires it (make test with the
                                               test named in TESTS).
   Reading check                               TIM_ANCHOR.read_log2 resets to 5, so the check is on from
                                               acquisition. The 8K shift threshold of cdm_acq_read, which
                                               read every positive window shift as one 8192 samples earlier
                                               (design review Y7), is fixed. Of the 8K echo sweep only
                                               top_8k_acq_echo_090 was rerun with the check on at reset, and
                                               the tests whose figures are given above with the check off
                                               were not rerun. The window shift W is added to the centroid as
                                               a value between −Nu/2 and Nu/2, while the range start of
                                               tracking follows every window move without a wrap, so a window
                                               that has moved more than Nu/2 in all since the timing report
                                               would put the centroid Nu samples, three profile periods, away
                                               from its profiles, and the check would move the anchor by as
                                               much (by reasoning, not run). The centroid is now held in the
                                               frame of the latest profile, but after the first comparison a
                                               window jump still restarts the gather and drops the waiting
                                               centroid (see Reading gather across window moves). The
                                               centroid carries about 72 samples of data self-noise a symbol
                                               in 2K guard 1/4 (estimated, 20 samples measured over 32
                                               symbols), tracking compares at the first profile end after a
                                               centroid arrives, so the two gathers line up only roughly, and
                                               tap weights are scaled per profile to the previous peak, which
                                               skews the power shares across a fade. Tap bins are 10.7
                                               samples wide in 2K, and the run of bins that starts a
                                               candidate needs 1/32 of the gathered power. The sums stay
                                               within 32 bits only while range positions stay within ±2·Nu/3,
                                               and an 8K centroid plus W is not clipped. TIM_READING.moves
                                               also clears at a timing report or integer word. The bit-serial
                                               quotient of cdm_acq_read holds the worst synthesis path
                                               (section 1.4). The report now also carries the window shift W,
                                               and cdm_trk_centroid moves the value by the step from W to the
                                               latest profile's shift, modulo Nu.
   Centroid frame                              cdm_acq_read skips the first position of every frame after the
                                               first, because the sample that ends a frame starts the next
                                               one and is taken by neither, where the acquisition datasheet
                                               (section 5.1) gives each frame every position from Ng/2 − (Nu
                                               + Ng)/2 to Ng/2 + (Nu + Ng)/2 − 1. It was found by reading
                                               while drawing mutant row 98 and is not fixed. The sample lies
                                               half a period from the paths, so its weight is small.
   Profile fit                                 LOOP_STATUS.tim_fit comes from the edges of each profile, so
                                               o_lock stays high about 4 symbols (2K) after a path appears
                                               outside the guard span. A path up to 2 samples past the guard
                                               counts as fitting. A path faded below the level in the latest
                                               profile is not judged. A path more than (P − Ng)/2 past the
                                               guard end wraps round the read range and can read as inside
                                               the span (later work on the read range).
   Pilot phase run                             The raw sums are immune to a gain change only on a flat
                                               channel. A run that follows one new phase moves the phase in
                                               place, and a symbol whose metric is at least 3/2 of the held
                                               phase's counts twice (channel estimator datasheet, section
                                               4.2). A switched 0 dB echo at Nu/4 reached at most 1.34 of the
                                               held metric in the unit cases, so the threshold keeps a margin
                                               only against the cases that were run. After a move the TPS
                                               frame index stays one off the new phase, and with TPS frame
                                               sync held the phase mismatch would send LOCKED to LOOP (design
                                               review Y33, not simulated). A larger phase_run keeps a wrong
                                               phase on the descriptors longer after a true phase change.
   Fading check                                The model's decode takes the channel extent and the CSI mean
                                               from the whole capture, assigns its packets to lock periods by
                                               sequence number and does not undo ADC clipping. Each check.py
                                               repeats the Doppler figure of its test instead of reading it
                                               from the capture.
   Path switch checks                          O_lock is judged at every clock against the bound of the
                                               interface specification (section 8.4) after the first window
                                               that fits, taken from the last beat of each window as the
                                               window locator sees it. An unplaced window counts as fitting,
                                               and the clock in which the testbench samples a beat and
                                               o_lock may differ from the design's by one. A flagged packet
                                               is numbered as the next in sequence, so the check that flagged packets lie
                                               within 12 symbols of the switch is exact only when no packet
                                               is missing, and it starts at the switch although time
                                               interpolation takes pilots of up to 3 symbols after it (design
                                               review Y13). The echo at exactly Ng of top_2k_echo_ng_on and
                                               top_8k_echo_ng_on has phase 0 and nulls every fourth carrier,
                                               which the model cannot decode either (design review Y12). The
                                               pilot phase is polled every 1/16 symbol from CHEST_STATUS and
                                               TPS_STATUS.phase_mismatch is not read. The removed-symbol
                                               tests count the packets of the 40 (2K) or 20 (8K) symbols
                                               after the removal against the packet rate less 2, with no
                                               allowance for the codewords that the removed symbol carried or
                                               for those that the outer decoder datasheet (section 3.4) lets
                                               go before the first group start of the new phase, so a block
                                               that meets the datasheet can fail them, and their gap check
                                               compares counts rather than the numbers of the missing
                                               codewords. The reading sweep judges EXTENT.span only, and
                                               prints EXTENT.centre and TIM_READING. Its wait of
                                               2^(n+1) + 2 symbols after the last window jump is derived
                                               from the tracking and acquisition datasheets (sections 6.7
                                               and 5.1), which give no figure, and it judges only from the
                                               end of that wait, so the window jump and the o_lock low that
                                               follow an earlier move are not judged. The flat fade test
                                               reports o_lock and the pilot phase without checking them.
   New units read by their designers only      cdm_acq_read, cdm_trk_read and the changed cdm_outer_sync,
                                               cdm_chest_phase, cdm_tps_frame, cdm_trk_profile and
                                               cdm_ctrl_lock were read in full only by their designers, and
                                               none was laid out.
   Doppler readout under gain steps            The readout of the tracking datasheet (section 6.5) sums pilot
                                               products that carry the front end's gain, which moves by up to
                                               about 9 dB between symbols under Rayleigh fading, so it reads
                                               high: 66.0 Hz for 45 Hz and 126.4 Hz for 100 Hz, where the
                                               floating-point reference on the true channel and on the
                                               model's pilots reads within the limit (verification plan,
                                               section 4.7, design review Y11). Even without the gain one
                                               block of 2^8 passes reads 45 Hz in 2K within its limit in only
                                               75 % of the loop model's blocks, 92 % with 2^9 and 100 % with
                                               2^10, so the test passes or fails with the channel draw. The
                                               third reading of top_2k_doppler_readout_180 (3769) is not
                                               explained by any block of the reference on the block's pilots,
                                               and later blocks of the 100 and 180 Hz runs cannot be placed
                                               because the dump does not show the passes that a fade hold
                                               leaves out.
   Window through a long fade                  The window stays put while a faded path is held in the window
                                               extent, for up to forget profiles (128 symbols at reset) and
                                               only while the union fits the guard span (design review Y10).
                                               A path in a fade for longer returns where the anchor has also
                                               forgotten it, outside the guard span or read as a post-echo. A
                                               path gone for good leaves the window off the middle of the
                                               other paths and the estimator on the set of the wider extent
                                               for forget profiles. A single path drifting
                                               against the window widens the window extent until the union
                                               leaves the guard span, so the window follows the drift at half
                                               its rate and then catches up at the step limit.
   Relock after a loss of signal               In top_2k_signal_loss_64qam the signal returns at symbol 76.1
                                               on a clean channel, but the lock state stays in LOOP until the
                                               TO_LOOP restart at symbol 264.0 and locks at 324.2. The test
                                               passes, because the specification gives no relock time after a
                                               loss of signal and the test bounds it only by the time-outs
                                               and the acquisition target. The cause was not traced.
   Flags after a loss of signal                A codeword that RS finds correct with the wrong first byte is
                                               flagged with every codeword up to the next correct group
                                               start (outer decoder datasheet, section 3.6), so up to 7
                                               correct codewords after the signal returns also leave
                                               flagged.
   AGC span step width                         The span step of cdm_fe_agc keeps the width of the
                                               integrator. A span sum at full error shifted by 12 bits would
                                               not fit it. By reading, a span that moves the gain holds only
                                               errors within the lock band or the late sum (at most 768), so
                                               it cannot overflow, but no test drives it there. The bench of
                                               fe_agc ties the FFT window start low, so a tuner word never
                                               waits there, and the width of the sum with a waiting step is
                                               shown by reasoning only.
   Extent hold across a mode change            The estimator's held extent updates only on symbols that
                                               produce an output, with the mode of the symbol before. This
                                               is safe only because a change of mode needs a flush, which
                                               clears the hold.
   Repeated testbench code                     The fractional echo stage of the testbench channel repeats
                                               the power, description and carrier-shift functions of the
                                               static echo stage instead of sharing them, and the one-cycle
                                               reset cases of ctrl_regs repeat one block per seed. The new
                                               cases of fe_hold repeat a block of about 30 lines, and the
                                               testbench of trk_loops_reacquire repeats the loop set-up of
                                               trk_lock and trk_handover.
   Packets before LOCKED in 8K                 In top_8k_acq_echo_1843_start_a and _b the first correct
                                               packet leaves at 8K symbol 22.9 while the lock state is LOOP
                                               until symbol 55.7. Whether that agrees with the interface
                                               specification (section 8.2) was not checked.
   Loops after a reading move                  The carrier and sampling loops re-acquire once the guard fit
                                               has fallen and risen after a move of the reading check, and
                                               the wait ends without a re-acquisition when the fit still
                                               holds at the fourth profile after the move (tracking
                                               datasheet, section 7.9, design review Y27). Four profiles were
                                               chosen to leave room for a path in a fade hiding the fall, and
                                               were not swept. Clearing the ramp accumulator drops a true
                                               tuner ramp learned before the move. With accumulated errors on
                                               (Doppler classes) the lock_count updates after the move take
                                               per-symbol errors with the acquisition gains. The field
                                               reacquiring is in no register, and its settle count of 7
                                               updates was reasoned from the estimator's delay and not swept.
   Fixed class at 28 Hz, draw 3                top_2k_rayleigh_28_fixed now runs fading draw 3 (design review
                                               Y28). Acquisition leaves a carrier ramp of about −0.0019
                                               spacings a symbol in the accumulator, the fixed class keeps it
                                               at first lock, and car_lock falls 10.0 symbols after lock at
                                               symbol 44.8 with a carrier error of 0.0402 spacings against
                                               0.025. Clearing the ramp at first lock held the draw in a
                                               trial but is expected to cost top_2k_drift, so the rule is
                                               left to the specification.
   Doppler readout gain factors                Only steps that a descriptor gives are taken out, so the moves
                                               of the tuner word before LOCKED stay in the first block
                                               (design review Y21), and the first reading of
                                               top_2k_doppler_readout_45 is 50.5 Hz for 45 Hz. Saturation of
                                               a scaled pass sum is covered by no test, and a gain step
                                               carried by a symbol that is dropped before the rotator is lost
                                               from the running factor. top_2k_doppler_readout_100 clips
                                               59,938 ADC samples over its run and passes; the clipping was
                                               not traced.
   Estimator extent after a move               Only moves of the reading check set reread. Earlier, Forget
                                               and Drift moves of the anchor keep the hold, because Earlier
                                               widens the extent anyway and Drift moves every profile. A tap
                                               that arrived within about 3 clocks of a reading move would be
                                               read partly over the old range. Taps are blocked during the
                                               candidate pass and profiles come every second symbol, so this
                                               cannot happen, but no assertion covers it. The hold compares
                                               sets, not coverage, so a narrower extent of the same set
                                               replaces the held one at once.
   Window extent                               A path gone for good keeps the window off the middle of the
                                               remaining paths, and the estimator on the wider set, for
                                               TIM_CFG.forget profiles. A single drifting path is followed at
                                               half its drift rate and then caught up at the step limit. A
                                               fade longer than forget still returns the path outside the
                                               guard span. The extent level follows a rising peak in steps of
                                               3 dB only (design review Y25), so a rise of less than 3 dB
                                               still lets images at ±P/4 some 13 to 14 dB down pass, as at
                                               symbol 357 of top_2k_doppler_readout_180, where the window
                                               moved by 130 samples without a lock fall. EXTENT reads the
                                               window extent, and the register's wording in the interface
                                               specification was not changed with it.
   Common phase under fading                   The bend of the common phase is now taken out of the pilots
                                               before time interpolation (design review Y19), which brought
                                               top_2k_rayleigh_99_moderate from 77 to 27 flagged packets of
                                               1,112 and top_8k_doppler_45 from 28 to 14 of 1,114, both still
                                               above their limits (section 1.2). The smooth phase takes a
                                               pass whole when it is within one top bit of the leaked power
                                               and leaves the rate by more than 1/16 turn (Y29), a threshold
                                               set by top_2k_detector_fast and not swept. A deep fade that is
                                               also a carrier step of more than 1/16 turn a symbol would be
                                               followed late.
   Reading gather across window moves          The centroid now carries its window shift and is held in the
                                               frame of the latest profile, and before the first comparison
                                               window jumps keep the gather and rule moves of the anchor
                                               restart it only beyond ±12 thirds in sum (design review Y26).
                                               After the first comparison a window jump still drops the
                                               waiting centroid and every rule move restarts the gather, as
                                               before. In top_2k_reading_461_p6 o_lock rises at symbol 76.3
                                               on the wrong reading after the switch and the move comes at
                                               112.29, after the hold. The profile minimum of 2^(n−2) before
                                               the first comparison is 0 in the RTL at n = 1, where the
                                               tracking datasheet (section 6.7) says at least one, which was
                                               noted in the proof of mutant row 108 and not checked.
   Outer decoder move                          The test of a removed symbol counts the bound of the outer
                                               decoder from the first packet of the new phase decoded without
                                               error, as its datasheet does (section 3.4), and keeps its
                                               older count from the removed symbol's codewords (23), which no
                                               document backs, because no document bounds the time from a
                                               removal to the first correct bits (design review Y31). In 8K,
                                               4 codewords leave not correct after packet 0 + 17 and the
                                               cause is not traced. The floating-point outer model has no
                                               flags of doubtful group phase (section 3.6). A codeword that
                                               straddles a slip of whole packets can pass RS when both sync
                                               bytes are 0x47, which section 3.4 does not say, and only the
                                               rule of section 3.6 flags it. The datasheet leaves open which
                                               byte of a cut packet is passed last and whether the codeword
                                               leaving on the byte that sets or clears the moved-phase state
                                               carries it.
   Fading test judgement                       A fading test's check.py does not run once the simulation has
                                               failed, so a failing run prints no per-period or model
                                               figures. A locked period with no packets counts as 0 %
                                               flagged. Packets lost while o_lock is high and wrong bits past
                                               the model's decode now fail a period (design review Y32), but
                                               gaps after a fall of o_lock are still allowed, as the
                                               testbench description specifies. The guard fit accepts a
                                               window with inter-symbol interference whenever the profile
                                               reads the wrong alias. Window positions are judged to within
                                               one sample, because the capture records a fractional start to
                                               the nearest sample.
   ==========================================  ==============================================================
