==========================================
Tracking (cdm_trk)
==========================================

1. Design
=========

``cdm_trk`` cuts FFT windows out of the baseband stream, measures the common
phase of each symbol on the continual pilots of the FFT pre-pass, and rotates
every carrier of the carrier pass by the accumulated common phase and the
window ramp. It also sends the NCO and sampling words to the front end. The
carrier, sampling and timing loops are not part of this release, so the
window never moves (W = 0), the NCO word holds only the acquisition
estimates and the sampling word stays at zero.

.. table:: Sub-modules

   =================  =======================================================
   Module             Function
   =================  =======================================================
   ``cdm_trk_win``    Window generator and descriptor stamp
   ``cdm_trk_rot``    Pilot selection, common phase, carrier rotator
   ``cdm_cordic``     Rotator and pilot-sum angle, see the CORDIC datasheet
   =================  =======================================================

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ===============  ===  ====================  ==============================================================
   Port             Dir  Type                  Function and timing
   ===============  ===  ====================  ==============================================================
   i_bb_valid       in   logic                 Baseband strobe, at least 2 clocks apart (32 at the boundary)
   i_bb_data        in   ``cplx_t``            Baseband sample
   i_timing_valid   in   logic                 Loads the window phase, mode, guard and fractional word
   i_timing_count   in   [31:0]                Sample count of the first sample of an FFT window
   i_timing_mode    in   ``mode_e``            Mode of the windows
   i_timing_guard   in   ``guard_e``           Guard of the windows
   i_frac_word      in   signed [23:0]         Fractional offset word, loaded with ``i_timing_valid``
   i_int_valid      in   logic                 Loads ``i_int_word``
   i_int_word       in   signed [23:0]         Integer offset word
   i_constellation  in   ``const_e``           Stamped into the descriptor at each window start
   i_rate           in   ``rate_e``            Stamped into the descriptor at each window start
   i_bin_valid      in   logic                 FFT bin strobe, at least 2 clocks apart
   i_bin            in   ``bin_beat_t``        FFT bin of either pass
   i_bin_desc       in   ``desc_t``            Descriptor of the bin
   o_win_valid      out  logic                 Window beat, 1 clock after the sample's ``i_bb_valid``
   o_win            out  ``win_beat_t``        Window sample, ``first`` on the first of Nu beats
   o_win_desc       out  ``desc_t``            Descriptor of the window, changes with ``first``
   o_cell_valid     out  logic                 Rotated carrier strobe, at least 32 clocks apart
   o_cell           out  ``cell_beat_t``       Rotated carrier, ``first`` on k = 0, ``last`` on k = K−1
   o_cell_desc      out  ``desc_t``            Descriptor of the carrier pass, changes with ``first``
   o_nco_mode       out  ``mode_e``            Mode of the last timing report
   o_nco_word       out  signed [23:0]         NCO word, carrier spacings with 16 fraction bits
   o_nco_update     out  logic                 One clock when ``o_nco_word`` changes
   o_sfo_word       out  signed [15:0]         Sampling word, always 0 in this release
   o_sfo_update     out  logic                 One clock, in the first clock after reset or flush
   ===============  ===  ====================  ==============================================================

3. Window generator
===================

The unit counts baseband strobes from 0 after reset or flush, the same count
as acquisition. On ``i_timing_valid`` it takes the period P = Nu + Ng of the
reported mode and guard. A reported count in the past is moved forward by
whole periods, one period per clock, to the first count at or after the next
sample, and a count in the future is kept. The first window starts on that
count and the next ones every P samples. Each window emits the Nu samples from its start as ``o_win`` beats,
one clock after each sample, and skips the Ng samples that follow.

A new ``i_timing_valid`` abandons a window in progress without a ``last``
beat and restarts the alignment. The descriptor is stamped at each window
start as listed below.

.. table:: Window descriptor

   ================  ========================================================
   Field             Value
   ================  ========================================================
   mode, guard       From the last timing report
   constellation     ``i_constellation`` at the window start
   rate              ``i_rate`` at the window start
   seq               0 for the first window after reset or flush, then +1
   sym_idx           seq modulo 4
   pilot_phase_ok    0
   frame_sync        0
   seq_break         1 on the first window after reset, flush or a timing report
   win_shift         0
   est_valid         0
   ================  ========================================================

4. Common phase
===============

4.1 Pilot selection
-------------------

The unit reads the pre-pass (``pass`` = ``PASS_PILOT``) of each symbol.
When the second bin of a pass is one carrier above the first, the pass is
widened for the integer search and only the centre bin (m = 0) of each group
of 17 is used. Otherwise every bin is a continual pilot. Each bin is held
until the next one arrives, so that the first bin can be classified.

4.2 Window ramp
---------------

W is the window shift of the bin descriptor, the number of samples by which
the window has moved earlier, modulo Nu. A move of W samples multiplies bin
k by exp(−j·2π·(k − (K−1)/2)·W/Nu), so every pilot and every carrier is
turned by

   ramp(k) = 2π·(k − (K−1)/2)·W/Nu,

on the signed index of the true FFT bin, (K−1)/2 being 852 in 2K and 3408 in
8K. The product (k − (K−1)/2)·W is taken modulo Nu and scaled to 2^-16 turn.
A ramp on the unsigned index would add 2π·852·W/2048 to the pilot phase at
every window move, which a carrier loop would take as a frequency error.

4.3 Accumulated phase
---------------------

The rotated pilots Y_s(p) of the pass are stored, up to 255 per symbol, and
the unit forms

   z = Σ_p Y_s(p)·conj(Y_{s−1}(p)),  c_s = c_{s−1} + arg z  (modulo 2π),

with the products scaled by 2^-8 and the sum normalized to 16 bits before
its angle is taken. c_s is held in 2^-16 turn and is 0 after reset or
flush. The increment is skipped, leaving c_s = c_{s−1}, for the first pass
after reset or flush, when ``seq`` is not one more than that of the previous
pass, when ``seq_break`` is set, and when the pilot count differs from the
previous pass. The stored pilots are replaced in every case. Because the
correction is the accumulated phase and not the increment, a phase error on
one symbol alone is removed from that symbol and leaves the next one
untouched.

5. Carrier rotator
==================

Every carrier-pass bin (``pass`` = ``PASS_CARRIER``) is rotated by

   exp(j·(ramp(k) − c_s))

in the CORDIC, rounded to nearest and saturated to 16 bits, and leaves as
``o_cell`` with the carrier index of the bin. ``o_cell_desc`` is the bin
descriptor of the carrier pass. Carriers wait in a four-entry queue while c_s
of their symbol is formed, which takes about 70 clocks after the last
pre-pass bin. A carrier leaves the queue no sooner than 32 clocks after the
one before it, so ``o_cell_valid`` is at least 32 clocks apart whatever the
timing of the pre-pass. With no wait a carrier leaves 24 clocks after the
clock that samples its ``i_bin_valid``. When the carrier pass starts before
c_s is ready, as it does after a widened pre-pass, the carriers that queued
stay that many slots late until the end of the pass.

Only the first carrier of a pass waits for c_s. The rest of the pass keeps
the c_s taken with its first carrier, so the late carriers of one pass are
not turned by the phase of a pre-pass that follows at once. A carrier pass
with no pre-pass before it uses the last c_s.

6. Front-end words
==================

``o_nco_word`` follows the sum of the fractional word of the last timing
report and the integer word of the last ``i_int_valid``, both 0 after reset
or flush. The word changes only in the clock after the first beat of a
window, with a one-clock ``o_nco_update``, so the front end sees at most one update per
symbol and none before the first window. ``o_nco_mode`` is the mode of the
last timing report. ``o_sfo_word`` is 0, with one ``o_sfo_update`` pulse in
the first clock after reset or flush.

7. Reset, flush and errors
==========================

``i_rst_n`` low and ``i_flush`` high have the same effect. They clear the
count, the window phase, ``seq``, c_s, the pilot history state, the queue and
the words. The unit takes a sample or a bin in the first clock after them.
RAM contents are left alone and are never used before they are written
again. The unit reads no register field other than ``i_constellation`` and
``i_rate``.

Assertions report baseband strobes or bins on consecutive clocks, a queue
overflow, rotated carriers closer than 32 clocks, more than 255 pilots in a
pass, a symbol position outside its period and an NCO update away from a
window start. A queue overflow means that the carrier pass started long
before the pre-pass ended, which the FFT never does.

8. Memories
===========

The memories are listed below.

.. table:: Memories

   ==================  =========  ================  ===================================
   Memory              Size       Wrapper           Use
   ==================  =========  ================  ===================================
   Pilot history       256 x 32   ``cdm_ram_1r1w``  Rotated pilots of the previous pass
   Carrier queue       4 x 61     ``cdm_fifo``      Carriers waiting for c_s
   ==================  =========  ================  ===================================

9. Measured results
===================

The test ``trk_window`` feeds a counting baseband stream and checks every
window beat, first flag and descriptor field against a model of the window
rule in its generator. It covers a timing count in the past, a timing change
that abandons a window, the integer word, a flush in mid-stream and 8K
windows after it. All 39,840 beats, 14 windows, the 4 NCO updates with their
words and the two sampling-word pulses match.

The test ``trk_rot`` drives 14 symbols of 2K guard 1/8 through an echo of
0.5 at 40 samples and AWGN at 40 dB, with a common phase drift of 0.37 rad
per symbol and an extra 5° on symbol 6 only. The window moves 1 sample
earlier at symbol 9 and 3 samples at symbol 11 (``win_shift`` 1 and 3), and
the pre-pass of symbol 4 is widened. Every carrier pass starts right after
its pre-pass, and the pre-pass after every odd symbol follows the last
carrier bin by 2 clocks, so late carriers still leave while the next c_s is
formed. The bins come from numpy FFTs of the time-domain windows, and the
numpy model applies the centred ramp and the accumulated phase. The test
also checks that rotated carriers are at least 32 clocks apart. The results
are below.

.. table:: Results of trk_rot

   ==========================================================  ===========  ===========
   Figure                                                      Measured     Limit
   ==========================================================  ===========  ===========
   Rotated carriers against the model, below a unit cell       −78.7 dB     −60 dB
   Residual common phase against the model, worst symbol       0.006°       0.05°
   Accumulated phase c_s against the model, worst symbol       0.006°       0.05°
   Residual common phase, step between symbols, worst          0.11°        0.3°
   Residual common phase, worst symbol                         0.13°        1°
   ==========================================================  ===========  ===========

The residual phase is measured against the channel seen on the first
symbol. It stays flat through the 5° step and through both window moves.
The accumulated phase is probed inside the unit, because no port carries it
before the carrier loop exists. Both tests pass in the simulator and in
Verilator, in under 5 seconds each.
