==============================
Chertsey-DEMOD Known Issues
==============================

1. Open Items
=============

Each line below is a failing test, a missed or unmeasured target, a feature
not yet built or a weakness found by a test, a review or by reasoning. Work
may land with them. A release has every feature and no known data corruption
or hang. No test of ``make test`` fails today, so ``dv/known_failures.txt``
is empty.

1.1 Features not yet built
--------------------------

.. table:: Features not in this release

   ==========================================  ==============================================================
   Feature                                     Consequence
   ==========================================  ==============================================================
   Carrier, sampling and timing loops          No tracking of carrier, sampling or timing drift after
                                               acquisition. The window stays where acquisition placed it,
                                               up to (1 − f)·Ng/2 samples early with f the edge fraction.
                                               Design review R1 is not covered.
   Channel impulse response transform          The FFT has no impulse-response memory (R2, and the profile
                                               part of R3).
   Delay-spread measurement                    The interpolator set is chosen by ``CHEST_CFG.interp_set``.
   Frame index on the data cells               ``cdm_tps`` drives the frame reference, but the equalizer
                                               does not read it yet, so ``sym_idx`` on the data cells stays
                                               modulo 4 and the descriptor's ``frame_sync`` stays low.
   MER, noise variance and capture             No MER readout (R8, second review S3) and no capture buffer.
                                               Their APB windows answer PSLVERR.
   ==========================================  ==============================================================

1.2 Targets not measured
------------------------

.. table:: Customer targets without a measurement

   ==========================================  ==============================================================
   Target                                      Reason
   ==========================================  ==============================================================
   Implementation MER of 45 dB, 8K 64-QAM      Needs the MER readout and an 8K top-level test.
   MER readout within 0.3 dB of the model      Needs the MER readout.
   Sensitivity within 0.3 dB of the model      Needs a 2K 64-QAM rate 2/3 BER sweep at the top level.
   First packet within 140 symbols with        The top-level tests run without carrier or sampling offset.
   ±8 spacings and ±50 ppm                     Without offsets, lock is reported at symbol 31.
   Corner cases of the requirements            Not run at the top level: echo at exactly the guard length,
                                               offset of half a spacing, Doppler, retune under traffic.
                                               The AGC step in mid-symbol runs as top_2k_agc_step.
   Soft metrics before lock in 8K at high       top_random on seeds 2, 3 and 4 (8K, 16-QAM 7/8 or 64-QAM
   rates                                       3/4) delivers every packet correct, but before lock the
                                               soft-metric checker finds 63 pairs that match no equalized
                                               symbol. Which side departs is open. The runs are listed in
                                               ``dv/known_failures.txt``.
   Cover points of the verification plan       Eleven of the twelve are collected (``doc/verification.rst``,
                                               section 5). The per-carrier MER is not built. No test runs a
                                               sampling offset, an FFT overrun, an erased symbol, a retune,
                                               a noisy enough channel for RS corrections, or a table access
                                               of 15 wait states, so those bins stay at 0.
   ==========================================  ==============================================================

1.3 Sign-off steps not complete
-------------------------------

.. table:: Sign-off steps

   ==========================================  ==============================================================
   Step                                        State
   ==========================================  ==============================================================
   ``make synth``                              Met at the slow corner with ideal clocks (+30.3 ps). Hold and
                                               the fast corner are checked only in unit layouts.
   ``make pnr``                                Run for ``cdm_vit`` and ``cdm_outer`` only. ``cdm_sdm`` (108
                                               macros) does not fit the column floorplan at 20% utilization,
                                               and the other units and the full design have not been laid out.
   Netlist simulation                          The synthesized netlist has not run a top-level test, and the
                                               start from unknown values has not been checked.
   Single-port memory macros in layout         Only the two-port register-file macro has been through layout.
                                               Its write mask is tied high on the reading that 1 enables a
                                               bit, which no layout run can confirm.
   ``make coverage``                           Runs outside CI. The top-level tests now share one Verilator
                                               build, but their runs take 2 to 4 times the simulator's time.
                                               An estimated 24 minutes on 8 idle cores for the unit tests and
                                               29 of the 58 top-level runs would bring CI to about 43 minutes
                                               against the half-hour aim, before the remaining runs. The full run with
                                               every top-level test did not finish on the shared machine
                                               (``doc/coverage.rst``, section 3.1). The last complete run, on
                                               five top-level tests, measured 98.7% of lines and 97.7% of
                                               branches.
   ==========================================  ==============================================================

1.4 Weaknesses
--------------

.. table:: Known weaknesses

   ==========================================  ==============================================================
   Item                                        Reason
   ==========================================  ==============================================================
   Register stages with more than one adder    The front end rounds and saturates after an add in one stage
                                               (Farrow output, filter outputs, AGC integrator), and the FFT
                                               twiddle stage adds two products and a rounding constant.
                                               Synthesis meets the clock, but the stages break the rule of
                                               one 32-bit add per register stage.
   Survivor memory size                        The Viterbi traceback keeps 512 steps, where the plan named
                                               128, because a 128-step traceback lost BER at rates 5/6 and
                                               7/8.
   Pilot-phase failure latches                 ``pilot_phase_fail`` stays set until a flush or a sequence
                                               break.
   Estimate valid late                         ``est_valid`` rises eight symbols after the pilot-phase
                                               decision, later than the three symbols of history needed.
   Mutant proofs with abstractions             Fourteen mutants are proved equivalent. The proof of row 19
                                               uses a RAM model that passes write data only with its enable,
                                               rows 1, 5 and 12 match memories whole, and row 27 is waived
                                               as an equivalent bank mapping that the proof cannot pair.
   Top-level test run time                     The top-level tests share one build, which the simulator
                                               compiles in about a second. A 2K symbol takes about 0.5 s and
                                               an 8K symbol about 2 s, so the 31 top-level runs take about
                                               an hour of CPU time in the simulator and two to three times
                                               that in Verilator.
   Reference model outer lock                  The model's outer decoder has lock rules of its own (four
                                               confirmations, eight misses), not the programmable ones.
   ==========================================  ==============================================================
