==============================
Chertsey-DEMOD Known Issues
==============================

1. Open Items
=============

Each line below is a failing test, a missed target, a feature not yet built
or a weakness found by a test, a review or by reasoning. Work may land with
them. A release has every feature and no known data corruption or hang.

1.1 Features not yet built
--------------------------

.. table:: Features not in this release

   ==========================================  ==============================================================
   Feature                                     Consequence
   ==========================================  ==============================================================
   Carrier, sampling and timing loops          No tracking of carrier, sampling or timing drift after
                                               acquisition. The window stays where acquisition placed it,
                                               which is up to (1 − f)·Ng/2 samples early (R1 not covered).
   Channel impulse response transform          The FFT has no impulse-response memory (R2, R3 profile part).
   Delay-spread measurement                    The interpolator set is chosen by ``CHEST_CFG.interp_set``.
   TPS and frame sync (``cdm_tps``)            TPS cells are dropped at the top level. ``sym_idx`` stays
                                               modulo 4 and ``frame_sync`` stays low.
   MER, noise variance and capture             No MER readout (R8, second review S3), no capture buffer.
                                               Their APB windows answer PSLVERR.
   Synthesis and layout sign-off               ``make synth`` and ``make pnr`` are not part of CI and have
                                               not passed at full size.
   ==========================================  ==============================================================

1.2 Weaknesses
--------------

.. table:: Known weaknesses

   ==========================================  ==============================================================
   Item                                        Reason
   ==========================================  ==============================================================
   Register stages with more than one adder    The front end rounds and saturates after an add in one stage
                                               (Farrow output, filter outputs, AGC integrator) and the FFT
                                               twiddle stage adds two products and a rounding constant. No
                                               synthesis run has shown these paths yet.
   Outer sync needs eight confirmations        Lock needs a 0xB8 eight packets after another, so
                                               ``OUTER_CFG.sync_confirm`` below 8 has no effect, and outer
                                               sync takes up to about 17 packets plus the Forney fill.
   Survivor memory size                        The Viterbi traceback keeps 512 steps, where the plan named
                                               128, because a 128-step traceback lost BER at rates 5/6 and
                                               7/8.
   Pilot-phase failure latches                 ``pilot_phase_fail`` stays set until a flush or a sequence
                                               break.
   Estimate valid late                         ``est_valid`` rises eight symbols after the pilot-phase
                                               decision, later than the three symbols of history needed.
   ==========================================  ==============================================================
