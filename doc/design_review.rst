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

   ====  ========  ==========================================================  ===========================================================  ==============================================
   Row   Severity  Failing case                                                Fix                                                          Test
   ====  ========  ==========================================================  ===========================================================  ==============================================
   R1    Serious   2K guard 1/4, paths at apparent delays 40 and 501. A        The impulse response is read in the frame of the window     Not built yet. The timing loop is not in this
                   one-sample window move is cancelled by the rotator, the     that produced it (tap minus that symbol's W, modulo Nu/3).  release.
                   profile does not change, and the window runs away.
   R2    Serious   2K guard 1/32. The estimator writes the next impulse-        Requests on every second symbol only, transformed after     Not built yet. The impulse-response memory is
                   response request into words that are still being           the next symbol transform, read back with zeros written     not in this release.
                   transformed, and stale padding remains.                     behind during a carrier pass with no writes.
   R3    Serious   8K guard 1/4, 0 dB echo at 1843.2 samples. The pilot-grid   Acquisition takes the leading edge of the correlation       ``acq_echo`` (unit test of the correlator with
                   profile aliases at Nu/3, and the correlator plateau lets    plateau. Tracking reads the profile only over Ng/2 ± Nu/6  a 0 dB echo at the guard length). The profile
                   coarse timing land anywhere in 1843 samples.                of the window frame.                                        range is not built yet.
   R4    Serious   45 continual pilots in 2K, all on k ≡ 0 mod 12, give 1545   Continual pilots fall 12/11/11/11 (2K) and 45/44/44/44     Table self-check in the reference model,
                   and 1501 data cells instead of 1512, so every symbol is     (8K) on k ≡ 0, 3, 6, 9 mod 12, and TPS carriers are never  ``model_selfcheck`` with a deliberately bad set.
                   erased.                                                     multiples of 3. The chapter's 177 for 2K is a misprint.     The top-level erased-count check is not built.
   R5    Serious   A 5° phase hit on one symbol. Correcting by the increment   The rotator corrects by the accumulated phase c_s, and the  ``trk_phase_step``
                   moves the error to the next symbol. A window move puts a    pre-pass bins are turned by the window ramp before z_p is
                   2.6 rad slope into z_p.                                     formed.
   R6    Serious   Outer sync locks three packets after a 0xB8, and up to      Lock needs a confirmed 0xB8, which starts a free-running    ``outer_group_phase``, ``outer_sync_errors``
                   seven packets leave wrongly descrambled. An uncorrectable   packet counter. The descrambler restarts from the counter,
                   packet carrying the 0xB8 stops the restart.                 sync bytes leave as 0x47, and output begins with the first
                                                                               whole group after the Forney deinterleaver has filled.
   R7    Serious   8K guard 1/32 at +100 ppm. A unit scheduled at exactly 18   Units accept a sample every 16 clocks at the Farrow rate    ``fe_ppm`` for the front end. The acquisition
                   or 36 clocks drops samples, and the Farrow can give two     and every 32 clocks at baseband.                            and window generator part is not built yet.
                   outputs for one input.
   R8    Medium    64-QAM at 20 dB C/N reads 20.36 dB with decided points.     Constant per-constellation correction of the dB values.     Not built yet. MER readout is not in this
                                                                                                                                            release.
   R9    Serious   Guard 1/4 with a 0 dB echo at Nu/4. |H|² is 4, 2, 0, 2 on   The pilot phase is decided and checked on power summed     ``chest_pilot_phase``
                   k mod 4 = 0 to 3, so a one-symbol power test picks the      over four symbols, each hypothesis advancing one offset
                   wrong phase on three symbols of four.                       per symbol.
   R10   Serious   8K guard 1/4 at 100 ppm. Edge pilots turn by up to 2.68     Coherent sums within at least 8 sub-bands, magnitudes       ``acq_integer``
                   rad between symbols and the coherent integer-search peak    added across sub-bands.
                   drops to 0.17.
   R11   Minor     The widened pre-pass needs 3,009 bins in 8K and 765 in 2K.  Budgets of 6,100 and 1,600 clocks.                          ``fft_prepass``
   R12   Minor     Guard 1/32 is the worst case for rejecting 8K.              Acquisition budget stated at guard 1/32.                    Not built yet. The acquisition-time run needs
                                                                                                                                            the full chain.
   R13   Minor     Acquisition driven by TPS needs about 167 symbols.          The measurement programs constellation and code rate.       Not built yet. TPS is not in this release.
   ====  ========  ==========================================================  ===========================================================  ==============================================

2. Second Review
================

A second reading of the plan found the cases below. Each is entered with the
same columns.

.. table:: Second review findings

   ====  ========  ==========================================================  ===========================================================  ==============================================
   Row   Severity  Failing case                                                Fix                                                          Test
   ====  ========  ==========================================================  ===========================================================  ==============================================
   S1    Serious   2K 64-QAM rate 2/3. An inner relock drops 34 symbols (126   A symbol lost anywhere sets ``seq_break`` on the next       ``outer_restart``
                   packets) without a flush. Sync bytes still recur, the       symbol's descriptor. The Viterbi decoder passes it on as a
                   packet counter is off by 6, and every packet leaves         restart bit, and the outer decoder restarts sync, packet
                   wrongly descrambled and unflagged.                          counter and Forney fill on it.
   S2    Serious   2K guard 1/4, 0 dB echo at 461 samples. The hypothesis      The leading edge is the upward threshold crossing that      ``acq_echo``
                   counter wraps inside the plateau, so the first position     begins the plateau holding the peak, searched circularly
                   above threshold is the wrap point and the window is 200     over the period.
                   samples late.
   S3    Serious   Per-carrier MER over 256 symbols. Scattered-pilot carriers  Each carrier is normalized by its own count of data cells,  Not built yet. Per-carrier MER is not in this
                   hold data in 192 symbols only, so they read 1.25 dB high,   and carriers without data cells are marked not measured.    release. The rule is in the test plan.
                   and continual pilots read perfect.
   S4    Serious   The window ramp over the unsigned carrier index leaves a    Both ramps use the signed index k − (K−1)/2.                ``trk_window_ramp``
                   common phase of 2π·852/2048 after a one-sample move, which
                   the carrier loop takes as a frequency error.
   S5    Serious   5 MHz channel. ADC DC moves to −64/7 MHz, the half-band     DC is removed from the ADC samples before the fs/4 mix.     ``fe_dc_offset``
                   passes it at −6 dB, and the Farrow output rate of 80/7 MHz
                   aliases it to +2.29 MHz, inside the band.
   ====  ========  ==========================================================  ===========================================================  ==============================================
