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
                   profile does not change, and the window runs away.        Nu/3).                                                    The top-level run waits for the impulse-
                                                                                                                                       response stream.
   R2    Serious   2K guard 1/32. The estimator writes the next impulse-     Requests on every second symbol only, transformed after   Not built yet. The impulse-response memory
                   response request into words that are still being          the next symbol transform, read back with zeros written   is not in this release.
                   transformed, and stale padding remains.                   behind during a carrier pass with no writes.
   R3    Serious   8K guard 1/4, 0 dB echo at 1843.2 samples. The pilot-     Acquisition takes the leading edge of the correlation     acq_timing and acq_mode (0 dB echo at the
                   grid profile aliases at Nu/3, and the correlator plateau  plateau. Tracking reads the profile only over Ng/2 ±      guard length). trk_timing (unit, 0 dB echoes
                   lets coarse timing land anywhere in 1843 samples.         Nu/6 of the window frame.                                 at 0.9·Ng and Ng in 2K and 8K). The top-
                                                                                                                                       level run waits for the impulse-response
                                                                                                                                       stream.
   R4    Serious   45 continual pilots in 2K, all on k ≡ 0 mod 12, give      Continual pilots fall 12/11/11/11 (2K) and 45/44/44/44    The table check of make test-model, with a
                   1545 and 1501 data cells instead of 1512, so every        (8K) on k ≡ 0, 3, 6, 9 mod 12, and TPS carriers are       deliberately bad set. The top-level erased-
                   symbol is erased.                                         never multiples of 3. The chapter's 177 for 2K is a       count check waits for a working chain.
                                                                             misprint.
   R5    Serious   A 5° phase hit on one symbol. Correcting by the           The rotator corrects by the accumulated phase c_s, and    trk_rot
                   increment moves the error to the next symbol. A window    the pre-pass bins are turned by the window ramp before
                   move puts a 2.6 rad slope into z_p.                       z_p is formed.
   R6    Serious   Outer sync locks three packets after a 0xB8, and up to    A confirmed 0xB8 starts a free-running packet counter.    outer_stream
                   seven packets leave wrongly descrambled. An               The descrambler restarts from the
                   uncorrectable packet carrying the 0xB8 stops the          counter, sync bytes leave as 0x47, and output begins
                   restart.                                                  with the first whole group after the Forney
                                                                             deinterleaver has filled.
   R7    Serious   8K guard 1/32 at +100 ppm. A unit scheduled at exactly    Units accept a sample every 16 clocks at the Farrow rate  inner_ppm (front end, acquisition and window
                   18 or 36 clocks drops samples, and the Farrow can give    and every 32 clocks at baseband.                          generator, 8K guard 1/32 at 8 MHz, ±100 ppm,
                   two outputs for one input.                                                                                          26 windows each) and fe_chain.
   R8    Medium    64-QAM at 20 dB C/N reads 20.36 dB with decided points.   Constant per-constellation correction of the dB values.   Not built yet. MER readout is not in this
                                                                                                                                       release.
   R9    Serious   Guard 1/4 with a 0 dB echo at Nu/4. \|H\|² is 4, 2, 0, 2  The pilot phase is decided and checked on power summed    chest_pilot_phase
                   on k mod 4 = 0 to 3, so a one-symbol power test picks     over four symbols, each hypothesis advancing one offset
                   the wrong phase on three symbols of four.                 per symbol.
   R10   Serious   8K guard 1/4 at 100 ppm. Edge pilots turn by up to 2.68   Coherent sums within at least 8 sub-bands, magnitudes     acq_int
                   rad between symbols and the coherent integer-search peak  added across sub-bands.
                   drops to 0.17.
   R11   Minor     The widened pre-pass needs 3,009 bins in 8K and 765 in    Budgets of 6,100 and 1,600 clocks.                        fft_symbols
                   2K.
   R12   Minor     Guard 1/32 is the worst case for rejecting 8K.            Acquisition budget stated at guard 1/32.                  Not built yet. The acquisition-time run
                                                                                                                                       needs the full chain.
   R13   Minor     Acquisition driven by TPS needs about 167 symbols.        The measurement programs constellation and code rate.     Not built yet. TPS is not in this release.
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
                   the packet counter is off by 6, and every packet leaves   a restart bit, and the outer decoder restarts sync,       by sdm_stream and vit_stream.
                   wrongly descrambled and unflagged.                        packet counter and Forney fill on it.
   S2    Serious   2K guard 1/4, 0 dB echo at 461 samples. The hypothesis    The leading edge is the upward threshold crossing that    acq_timing
                   counter wraps inside the plateau, so the first position   begins the plateau holding the peak, searched circularly
                   above threshold is the wrap point and the window is 200   over the period.
                   samples late.
   S3    Serious   Per-carrier MER over 256 symbols. Scattered-pilot         Each carrier is normalized by its own count of data       Not built yet. Per-carrier MER is not in
                   carriers hold data in 192 symbols only, so they read      cells, and carriers without data cells are marked not     this release. The rule is in the
                   1.25 dB high, and continual pilots read perfect.          measured (architecture, section 4.5).                     verification plan.
   S4    Serious   The window ramp over the unsigned carrier index leaves a  Both ramps use the signed index k − (K−1)/2.              trk_rot
                   common phase of 2π·852/2048 after a one-sample move,
                   which the carrier loop takes as a frequency error.
   S5    Serious   5 MHz channel. ADC DC moves to −64/7 MHz, the half-band   DC is removed from the ADC samples before the fs/4 mix.   fe_chain
                   passes it at −6 dB, and the Farrow output rate of 80/7
                   MHz aliases it to +2.29 MHz, inside the band.
   ====  ========  ========================================================  ========================================================  ============================================
