==========================================
Tracking (cdm_trk)
==========================================

1. Design
=========

``cdm_trk`` cuts FFT windows out of the baseband stream, measures the common
phase of each symbol on the continual pilots of the FFT pre-pass, and rotates
every carrier of the carrier pass by the accumulated common phase and the
window ramp. Three loops keep the receiver on the signal. The carrier loop
trims the NCO word, the sampling loop trims the Farrow rate, and the timing
loop moves the FFT window by whole samples. The carrier and sampling errors
come from the rotated pilots of the pre-pass, the timing error from the power
profile of the channel impulse response. Each loop is a PI filter with an
acquisition and a tracking gain set and its own lock detector. The carrier
loop also has a ramp term, so that it follows tuner drift without a lag.
Once locked, the carrier and sampling loops can take their errors from pilot
products accumulated over symbols, which holds lock through path Doppler
(section 7.8). The unit also measures the Doppler spread of the channel from
the coherence of the continual pilots (section 6.5).

The sub-modules are listed below.

.. table:: Sub-modules

   =====================  ========================================================
   Module                 Function
   =====================  ========================================================
   ``cdm_trk_win``        Window generator, window moves and descriptor stamp
   ``cdm_trk_rot``        Pilot selection, common phase, carrier rotator
   ``cdm_trk_err``        Sampling error from the half-band pilot sums
   ``cdm_trk_signal``     Pilot coherence test for the fade hold
   ``cdm_trk_scan``       Impulse-response tap placement and extent level
   ``cdm_trk_profile``    Extent hold, timing error and jump
   ``cdm_trk_anchor``     Read-range anchor of the profile
   ``cdm_trk_read``       Reading check of the profile period by the centroid
   ``cdm_trk_centroid``   Centroid held in the frame of the latest profile
   ``cdm_trk_loop``       PI filter and lock detector, one per loop
   ``cdm_trk_reacquire``  Wait for the guard fit after a reading move
   ``cdm_trk_dop``        Doppler spread from the lag-1 and lag-2 pilot coherences
   ``cdm_trk_dop_pkg``    Square-root and coherence tables of the readout
   ``cdm_trk_pkg``        Types and sizes shared by the sub-modules
   ``cdm_cordic``         Rotator and pilot-sum angles, see the CORDIC datasheet
   ``cdm_recip``          Reciprocal of the pilot distance, see its datasheet
   =====================  ========================================================

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   =================  ===  ====================  ==============================================================
   Port               Dir  Type                  Function and timing
   =================  ===  ====================  ==============================================================
   i_bb_valid         in   logic                 Baseband strobe, at least 2 clocks apart (32 at the boundary)
   i_bb_data          in   ``cplx_t``            Baseband sample
   i_timing_valid     in   logic                 Loads the window phase, mode, guard and fractional word
   i_timing_count     in   [31:0]                Sample count of the first sample of an FFT window
   i_timing_mode      in   ``mode_e``            Mode of the windows
   i_timing_guard     in   ``guard_e``           Guard of the windows
   i_frac_word        in   signed [23:0]         Fractional offset word, loaded with ``i_timing_valid``
   i_int_valid        in   logic                 Loads ``i_int_word`` and starts the loops
   i_int_word         in   signed [23:0]         Integer offset word
   i_constellation    in   ``const_e``           Stamped into the descriptor at each window start
   i_rate             in   ``rate_e``            Stamped into the descriptor at each window start
   i_bin_valid        in   logic                 FFT bin strobe, at least 2 clocks apart
   i_bin              in   ``bin_beat_t``        FFT bin of either pass
   i_bin_desc         in   ``desc_t``            Descriptor of the bin
   i_ir_valid         in   logic                 Impulse-response tap strobe, at least 2 clocks apart
   i_ir               in   ``ir_beat_t``         Tap of the profile, ``first`` on tap 0, ``last`` on tap N − 1
   i_ir_desc          in   ``desc_t``            Descriptor of the symbol whose pilots made the request
   i_car_cfg          in   ``loop_cfg_t``        Carrier loop gains and lock detector
   i_sam_cfg          in   ``loop_cfg_t``        Sampling loop gains and lock detector
   i_tim_cfg          in   ``loop_cfg_t``        Timing loop gains and lock detector
   i_car_det          in   ``det_cfg_t``         Carrier error accumulation and locked detector filter
   i_sam_det          in   ``det_cfg_t``         Sampling error accumulation and locked detector filter
   i_dop_avg_log2     in   [3:0]                 Doppler readout over 2^n passes
   i_tim_level        in   [7:0]                 Extent level, 1/256 of the peak tap power
   i_tim_max_step     in   [3:0]                 Largest window move per profile, samples
   i_gain_step        in   logic                 Described gain step of the front end, one clock
   i_gain_ratio       in   [15:0]                Its ratio, new over old, Q2.14, with ``i_gain_step``
   i_gain_inverse     in   [15:0]                Its inverse, old over new, Q2.14, with ``i_gain_step``
   i_tim_hold         in   [3:0]                 Profiles an extent edge is held, 0 turns the hold off
   i_tim_forget       in   [7:0]                 ``TIM_ANCHOR.forget``, profiles without the first path
                                                 before the anchor moves later, 0 illegal
   i_tim_read_log2    in   [3:0]                 ``TIM_ANCHOR.read_log2``, reading check over 2^n profiles
   i_tim_read_margin  in   [7:0]                 ``TIM_ANCHOR.read_margin``, samples at the 2K scale
   i_centroid         in   ``centroid_t``        Correlator centroid, section 6.7
   o_win_valid        out  logic                 Window beat, 1 clock after the sample's ``i_bb_valid``
   o_win              out  ``win_beat_t``        Window sample, ``first`` on the first of Nu beats
   o_win_desc         out  ``desc_t``            Descriptor of the window, changes with ``first``
   o_cell_valid       out  logic                 Rotated carrier strobe, at least 32 clocks apart
   o_cell             out  ``cell_beat_t``       Rotated carrier, ``first`` on k = 0, ``last`` on k = K−1,
                                                    bend b_s in ``common_phase``
   o_cell_desc        out  ``desc_t``            Descriptor of the carrier pass, changes with ``first``
   o_nco_mode         out  ``mode_e``            Mode of the last timing report
   o_nco_word         out  signed [23:0]         NCO word, carrier spacings with 16 fraction bits
   o_nco_update       out  logic                 One clock when ``o_nco_word`` changes
   o_sfo_word         out  signed [15:0]         Farrow rate trim, 2^-24 per LSB
   o_sfo_update       out  logic                 One clock when ``o_sfo_word`` changes, and after reset or flush
   o_extent           out  ``extent_t``          Channel extent of the last profile
   o_status           out  ``trk_status_t``      Loop errors, integrators, locks, W and the applied words
   =================  ===  ====================  ==============================================================

3. Window generator
===================

3.1 Window phase
----------------

The unit counts baseband strobes from 0 after reset or flush, the same count
as acquisition. On ``i_timing_valid`` it takes the period P = Nu + Ng of the
reported mode and guard. A reported count in the past is moved forward by
whole periods, one period per clock, to the first count at or after the next
sample, and a count in the future is kept. The first window starts on that
count and the next ones every P samples unless the timing loop moves them.
Each window emits the Nu samples from its start as ``o_win`` beats, one clock
after each sample, and skips the Ng samples that follow.

A new ``i_timing_valid`` abandons a window in progress without a ``last``
beat, restarts the alignment and sets W to 0.

3.2 Window end and moves
------------------------

The first sample after the Nu window samples is the window end. Everything
that changes the window or the front end is applied there, inside the guard
interval, so that no window sees a change in the middle. A pending window
move of m samples (positive is later) is applied, W becomes (W − m) modulo
Nu, and the next window starts P + m samples after the current one. The NCO
and sampling words are sent if they have changed (section 8).

Moves come from the timing loop of section 7.1, which centres the window
extent of section 6.4 in the guard. The first move after a restart is at
most Ng/2 samples and later moves at most 15, against a guard of at least 64
samples, so a move never reaches the next window start. W is the number of
samples by which the window has moved earlier since the timing report.

3.3 Descriptor
--------------

The descriptor is stamped at each window start as listed below.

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
   win_shift         W of the window
   est_valid         0
   gain_step         1 on the first window after an ``i_gain_step`` pulse
   gain_ratio        ``i_gain_ratio`` of that pulse, with gain_step
   gain_inverse      ``i_gain_inverse`` of that pulse, with gain_step
   ================  ========================================================

The gain fields are 0 on every other window. A pulse in the clock of a
window start applies to the next window.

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

A window that has moved W samples earlier multiplies bin k by
exp(−j·2π·(k − (K−1)/2)·W/Nu), so every pilot and every carrier is turned by

   ramp(k) = 2π·(k − (K−1)/2)·W/Nu,

on the signed index of the true FFT bin, (K−1)/2 being 852 in 2K and 3408 in
8K. The product (k − (K−1)/2)·W is taken modulo Nu and scaled to 2^-16 turn.
A ramp on the unsigned index would add 2π·852·W/2048 to the pilot phase at
every window move, which the carrier loop would take as a frequency error.
Because the pilots are turned before any error is formed, a window move
reaches neither the carrier nor the sampling error.

4.3 Accumulated phase
---------------------

The rotated pilots Y_s(p) of the pass are stored, up to 255 per symbol, and
the unit forms

   z_p = Y_s(p)·conj(Y_{s−1}(p)),  c_s = c_{s−1} + arg Σ_p z_p  (modulo 2π),

with the products scaled by 2^-8 and the sum normalized to 16 bits before
its angle is taken. c_s is held in 2^-16 turn and is 0 after reset or
flush. The increment is skipped, leaving c_s = c_{s−1}, for the first pass
after reset or flush, when ``seq`` is not one more than that of the previous
pass, when ``seq_break`` is set, and when the pilot count differs from the
previous pass. Such a pass gives no loop error either. The stored pilots are
replaced in every case. Because the correction is the accumulated phase and
not the increment, a phase error on one symbol alone is removed from that
symbol and leaves the next one untouched.

4.4 Smooth phase and bend
-------------------------

c_s carries three parts. The residual of the carrier loop turns it at a
rate that changes slowly, over the settling time of the loop (section 7.7).
Phase noise of the tuner is common to every carrier and differs from one
symbol to the next. The third part is the phase of the channel weighted by
pilot power, which under Rayleigh fading swings by up to 24° a symbol where
two paths cancel, while the channel of each carrier still turns smoothly.
The channel estimator interpolates pilots four symbols apart in time, so the
first part must stay on its pilots and the other two must come off them.

The unit therefore splits c_s into a smooth phase ĉ_s and a bend
b_s = c_s − ĉ_s. The smooth phase advances by the angle of a leaked sum of
the pilot-product sums,

   P_s = P_{s−1} + (Σ_p z_p − P_{s−1})·2^-3,  ĉ_s = ĉ_{s−1} + arg P_{s−1},

so it turns at the mean rate of the last eight or so passes, weighted by
their pilot power. The symbols of a fade, whose products are weak, move it
little. The rate is taken from the sum of the pass before, so that the
vector of P_s never delays the carriers of pass s. Both sums hold 32 bits,
the step of the leak is rounded towards minus infinity, and P is normalized
to 16 bits before its angle is taken, as the sum of section 4.3 is.

A step of the carrier offset moves the increment of every later pass at
full power, which the leak would follow only over eight passes. A pass whose
increment differs from the rate by more than 1/16 turn (22.5°) is therefore
taken as such a step when its pilot sum is strong, that is when the top set
bit of the larger component of Σ_p z_p lies at most one bit below that of P,
so that a sum of about half the magnitude of P counts as strong. The
smooth phase then advances by the whole increment, ĉ_s = ĉ_{s−1} + arg Σ_p
z_p, and P restarts from the pass's sum. The bend of that pass is the bend
of the pass before. The swings of up to 24° a symbol seen under two 99 Hz
Rayleigh paths come where the paths cancel, where the sum is expected to be
weak, so they are meant to stay in the bend. A pass whose increment is skipped leaves c_s and ĉ_s
unchanged, clears P and sets the rate to zero, so the next strong pass that
turns by more than 1/16 turn snaps. Both phases are 0 after reset or flush.

b_s goes with every carrier of the symbol to the channel estimator, which
turns its pilots back by it and its estimate of the symbol forward by it
(channel estimator datasheet, section 4.3). The estimator so interpolates
the channel with the smooth phase alone on it. A step of the carrier offset
of more than 1/16 turn a symbol enters ĉ_s in the pass that sees it, and a
smaller step within about eight passes. A carrier loop that settles after a
step leaves its residual in ĉ_s, where time interpolation handles it as it
did before the split.

5. Carrier rotator
==================

Every carrier-pass bin (``pass`` = ``PASS_CARRIER``) is rotated by

   exp(j·(ramp(k) − c_s))

in the CORDIC, rounded to nearest and saturated to 16 bits, and leaves as
``o_cell`` with the carrier index of the bin and the bend b_s of section 4.4
(``common_phase``). ``o_cell_desc`` is the bin descriptor of the carrier pass. Carriers wait in a four-entry queue while c_s
of their symbol is formed, which takes about 70 clocks after the last
pre-pass bin. A carrier leaves the queue no sooner than 32 clocks after the
one before it, so ``o_cell_valid`` is at least 32 clocks apart whatever the
timing of the pre-pass. With no wait a carrier leaves 24 clocks after the
clock that samples its ``i_bin_valid``. When the carrier pass starts before
c_s is ready, as it does after a widened pre-pass, the carriers that queued
stay that many slots late until the end of the pass.

Only the first carrier of a pass waits for c_s. The rest of the pass keeps
the c_s and b_s taken with its first carrier, so the late carriers of one
pass are not turned by the phase of a pre-pass that follows at once. A
carrier pass with no pre-pass before it uses the last c_s and b_s. The vector
of P (section 4.4) takes the rotator for one issue slot after the vector of
the pilot sum, ahead of the carriers.

6. Loop errors
==============

6.1 Carrier error
-----------------

The carrier error of symbol s is the increment arg Σ_p z_p of section 4.3,
in 2^-16 turn per symbol. A locked loop with accumulation on takes the angle
of the accumulated sum instead (section 7.8). A residual offset of Δf carrier spacings gives an
error of Δf·(Nu + Ng)/Nu·2^16, so one error LSB is close to one LSB of the
NCO word.

6.2 Sampling error
------------------

The pilots of the pass are split by the sign of k − (K−1)/2. The products
z_p of the upper half and of the lower half are summed separately, and the
mean signed index of each half is kept as a sum of indices and a count. The
sampling error is

   e = (arg Z_upper − arg Z_lower) / D,

in 2^-24 turn per carrier per symbol, where D is the mean index of the upper
half less that of the lower half (882 in 2K and 3458 in 8K for the team's
pilot sets) and the angle difference is taken modulo one turn. A rate error η of the receiver clock turns carrier k by
2π·k·η·(Nu + Ng)/Nu per symbol, so one error LSB is close to one LSB of the
sampling word (2^-24). The division uses ``cdm_recip`` on
D·n_upper·n_lower = S_upper·n_lower + S_lower·n_upper, where S are the index
sums (lower half negated) and n the counts. The error is skipped when a half
holds no pilot. A locked loop with accumulation on takes the same quotient
of the angles of the accumulated half-band sums (section 7.8). The angle difference stays inside half a turn up to 115 ppm
in 8K guard 1/4 with the team's set.

6.3 Timing error and extent
---------------------------

Tap t of an impulse response of N points (1024 in 2K, 4096 in 8K) lies at
t·Nu/(3N) = 2t/3 samples in the frame of the rotated carriers, which the
ramp has turned back to W = 0. In the frame of the window that produced the
profile it lies at 2t/3 + W, where W is the ``win_shift`` of ``i_ir_desc``.
The profile repeats every P = Nu/3 samples, so each tap is placed in a read
range of length P in that window frame. Positions are kept in thirds of a
sample. The centred position of tap t is

   v₀(t) = (2t + 3W − 3Ng/2 + Nu/2) modulo Nu,  delay = Ng/2 − Nu/6 + v/3,

and the tap is placed at

   v(t) = ((v₀(t) − a) modulo Nu) + a,

where a is the start of the read range of the profile (section 6.6). Without
an anchor a is 0 and the range is the centred one, Ng/2 − P/2 to Ng/2 + P/2.
With an anchor on a path at v = g, a = g − (Nu/2 − ⌊3Ng/2⌋), so the range runs
from (P − Ng)/2 before that path to Ng + (P − Ng)/2 after it.

The taps of a profile arrive in order, at least 2 clocks apart. The first
tap of a profile follows the last tap of the profile before it by more than
18,000 clocks, because the FFT reads a profile back only after a complete new
request and its inverse transform (FFT datasheet, sections 6.1 to 6.3). A
request holds 569 or 2,273 beats, at least 32 clocks apart (channel
estimator datasheet, section 2).

The tap power is re² + im². The extent level is T·2^k, which follows the
peak tap power Q of the previous profile and the rise of the profile's own
peak Q' over it in whole steps of 3 dB:

   T = ⌊Q·``i_tim_level``/256⌋,

where k is the largest integer from 1 to 7 with Q·2^k ≤ Q', or 0 when
Q' < 2Q. A tap belongs to the extent when its power is at least the level,
and the smallest and largest v among those taps give the first and last tap. Because
the profile is read once and is not stored, each tap is compared with all
eight levels T·2^k as it arrives, the first and last tap are kept for each,
and k selects one pair at the end of the profile.

The level follows a rising peak because the estimator's time interpolation
fails at a fast fade. Its error repeats with the four pilot phases, every 12
carriers, so the response shows an image of each path at ±P/4 (Nu/12
samples). With two 0 dB paths at 180 Hz in 2K, images 16 to 18 dB below the
own peak were seen on a profile whose peak had risen 6.0 dB, and against Q
alone they passed the reset level of 12 dB. Against a falling peak the level
stays at Q, so that a profile read while the channel fades is not measured
against its own noise. While the peak rises by up to 21 dB, the level lies
from 0 to 3 dB below ``i_tim_level``/256 of the own peak. An image within
3 dB of that level can therefore still pass after a small rise. The tap flag
that the reading check gathers (section 6.7) is needed as each tap arrives
and keeps the level T.

The first profile after reset, flush, a timing report or an integer word
only records its peak and gives neither an error nor an extent. A profile
with no tap at or above its level gives neither either.

The timing error is the middle of the window extent of section 6.4 minus
Ng/2,

   e = (w_first + w_last − Nu)·8/3,

in 1/16 sample. A positive error means that the paths lie late in the
window, so the window moves later. Note that the frame adds W, because a
window that moved W samples earlier sees every path W samples later. The
window extent is also the extent reported to the estimator and in the
status, in samples and rounded to nearest, as listed below.

.. table:: Extent fields

   =======  ==================================================================
   Field    Value
   =======  ==================================================================
   valid    A profile has given an extent since reset, flush, timing report or
            integer word
   centre   Middle of the extent in the frame of the producing window,
            (w_first + w_last)/6 + Ng/2 − Nu/6
   span     Last edge minus first edge, (w_last − w_first)/3
   shift    W of the window that produced the profile, the frame of centre
   reread   First extent after a move of the reading check (section 6.7),
            whose paths can lie a profile period from the previous extent
   =======  ==================================================================

Every path of a window free of intersymbol interference lies inside the
centred range, and acquisition places the first path within ±Nu/24 of its
place, so the first reading is unambiguous. A 0 dB echo at 0.9·Ng that also
shows 0.108·Nu before the main path (the alias at P) falls outside the range,
centred or anchored.

6.4 Extent hold
---------------

A path in a Rayleigh fade can drop below the level for a few profiles. An
extent that lost it would move the middle by half the path spread and back,
and the timing lock detector would fall at each fade. Each edge of the extent
is therefore held over ``TIM_CFG.hold`` profiles (``i_tim_hold``) and then
decays. The first and last positions found by the scan of section 6.3 are
the profile's own edges. The held edges carry the W of the profile that last
set them (W_h), and before the comparison they are moved into the frame of
the new profile by 3·d thirds, where d = W − W_h is taken modulo Nu into the
range −Nu/2 to Nu/2 − 1. The first edge of the extent is then chosen by the
rule below, and the last edge by the same rule mirrored (later instead of
earlier).

.. table:: First edge of the extent

   ======  ========================================================  ========================  =========
   Case    Condition                                                 First edge                Age
   ======  ========================================================  ========================  =========
   Own     ``hold`` 0, no held edge, moved edge outside 0 to         Own edge                  0
           Nu − 1, or own edge at most 6 thirds (2 samples) after
           the moved edge
   Held    Otherwise, with the age below ``hold``                    Moved edge                Age + 1
   Decay   Otherwise                                                 own − ⌊(own − moved)/2⌋   Unchanged
   ======  ========================================================  ========================  =========

The margin of 2 samples is needed because the edge tap of a fading path
wanders by a tap or two as its power changes against the level. Without it
the edge that the path set would age while the path is present, and decay
at its next fade. The chosen edges become the held edges with the W of the
profile. A path that stays below the level for up to
``hold`` profiles in a row therefore leaves the chosen extent as it was, and
a path that has gone for good leaves it after ``hold`` profiles and a few
halving steps. With the reset value of 8 the hold spans 16 symbols. Profiles that
give no extent leave the held edges and their ages alone. These are the
first one after a restart, those of a fade hold (section 7.5) and those that
the loops do not take because their symbol was windowed before the integer
word was applied or too soon after a fade hold (sections 7.3 and 7.5).

A path that stays in a fade for longer than the hold would still pull the
window onto the other paths, and it would return outside the guard span. The
timing error is therefore formed from a window extent, which widens at once
and narrows only when it must. Its edges w_first and w_last are held with the
same W as the held edges and moved into the frame of each new profile in the
same way, as m_first and m_last. The union fits when both moved window edges
lie in the read range and neither the chosen edges c_first and c_last nor the
moved ones leave the guard span of section 7.2 (Nu/2 − ⌊3Ng/2⌋ to
Nu/2 + ⌊3Ng/2⌋ thirds). Once the edges of a profile have been chosen, the
first window edge is found by the rule below, and the last one by the same
rule mirrored.

.. table:: First edge of the window extent

   ======  ========================================================  ============  =========
   Case    Condition                                                 First edge    Age
   ======  ========================================================  ============  =========
   Chosen  No window edges held, the union does not fit, c_first at  c_first       0
           most 6 thirds (2 samples) after m_first, or the age at
           ``forget``
   Kept    Otherwise                                                 m_first       Age + 1
   ======  ========================================================  ============  =========

While the union fits, a path that fades for longer than the hold therefore
leaves the window where it is for up to ``forget`` profiles (128 symbols at
the reset value of 64), the time for which the anchor of section 6.6 also
waits for it. The estimator receives the same extent, so its coefficient set
and centre keep covering the faded path, which is still received below the
level and must still be interpolated. The anchor and the jump test use the
chosen edges. A wider chosen extent is taken at once, and the window moves
to centre it. A window that would leave a path outside the guard span is
centred on the chosen extent again. A first path that the anchor forgets
falls outside the read range and leaves the window extent on that profile. A
path that has gone for good leaves the window off the middle of the other
paths for ``forget`` profiles, by up to half the spread they had, which costs
no margin against intersymbol interference. When the chosen extent does not
fit the guard span, the window extent equals it, so the jump test of section
7.1 is unchanged. Profiles that give no extent leave the window edges and
their ages alone.

Reset, flush, a timing report and an integer word clear the held edges and
the window edges. After such a restart the first hold − 1 profiles that give
an extent only gather edges, and give neither an error nor an extent. The first move of
section 7.1 therefore acts on the edges of ``hold`` profiles and also sees a
path that was in a fade during part of them. This delays the first move by
2·(hold − 1) symbols, 14 with the reset value.

6.5 Doppler readout
-------------------

The readout measures the Doppler spread from two coherences of the
continual pilots. For every pass that the carrier loop takes, and whose
previous pass it also took, the unit adds

   C1 = Σ_p ⌊Y_s(p)·conj(Y_{s−1}(p))·2^-8⌋·2^-8,  C2 = Σ_p ⌊Y_s(p)·conj(Y_{s−2}(p))·2^-8⌋·2^-8

to two complex block sums, the inner floor per product and the outer per
pass sum. The rotated pilots of two symbols back come from a second pilot
memory. Noise adds to neither sum on average, because it is independent
from symbol to symbol. After 2^n passes (n = ``i_dop_avg_log2``) the block
gives

   q = 1 − \|C2\|²/\|C1\|²

and the readout is the f_D·Ts·2^16 at which a classical Doppler spectrum,
with coherences J0(2π·f_D·Ts·m), gives the same q. The sums start again
after each block, and reset, flush, a timing report and the integer word
clear them and the valid bit. The readout keeps its value until the next
block ends. A block can give the value of the block before it.

The pilots carry the in-band and tuner gain of their own symbol, and a step
between symbols would weight the two lags apart. Each pass sum is therefore
brought to one gain for the whole block. The unit keeps a factor a_s for
each of the last three passes. A pass whose descriptor has ``gain_step`` set
takes a_s = a_{s−1}·g·2^-14, with g its ``gain_inverse``, and any other
pass takes a_s = a_{s−1}. The lag-1 pass sum is multiplied by a_s·a_{s−1}
and the lag-2 pass sum by a_s·a_{s−2}, after the shift by 2^-8, with a
floor, and saturated to 32 bits before it enters the block sum. A
``gain_inverse`` of 0 counts as no step. The factors are kept as a 15-bit
mantissa from 1 to 2 with a signed exponent, and all three return to 1 after
reset and flush. At the first pass after the end of a block or a clear, the
exponent of the newest factor is taken from all three. The block is then
scaled to within a factor of 2 of the gain of the pass before it, so the
block sums keep their headroom, and q does not depend on that constant.
Without a step every factor is exactly 1 and the sums are bit for bit those
of the unscaled rule. Gain moves that the front end makes while its gain is
not held carry no descriptor and stay in the sums.

The arithmetic uses one multiply per stage. Both block sums take the shift
that brings the larger part of C1 to 15 bits, so \|C1\|² lies between
2^28 and 2^31. The quotient q comes from the reciprocal of \|C1\|² (the
reciprocal datasheet), and the readout from a square root over the
normalized q and a correction to the exact coherence curve, both from the
tables of ``cdm_trk_dop_pkg``. These are generated by
``scripts/gen_doppler_table.py``. A lag-2 sum stronger than the lag-1 sum
reads 0. The readout is listed below.

.. table:: Doppler readout

   ==============================  ==========================================================
   Figure                          Value
   ==============================  ==========================================================
   Unit                            f_D·Ts in 2^-16, with Ts = (Nu + Ng)/f_bb
   Range                           0 to 12,500 (J0(2x) at its first zero), so 16 bits
   Resolution                      Steps of 1/128 to 1/512 of the value (about 14 LSB
                                   near 2,535), from a square-root table over the top
                                   8 bits of the normalized q
   Block                           2^n passes taken by the carrier loop, reset 2^8
   Accuracy against the model      1 % plus 32 LSB (``trk_doppler``)
   Static channel, 15 dB C/N       Below 336 in 95 % of 2^8-pass blocks (loop model)
   Two paths, 2K 45 Hz, 30 dB      339 to 1,011 for a true 826 (5 % and 95 % points)
   Two paths, 2K 100 Hz, 30 dB     1,541 to 1,982 for a true 1,835
   Two paths, 2K 180 Hz, 30 dB     2,995 to 3,421 for a true 3,303
   Two paths, 8K 45 Hz, 30 dB      2,997 to 3,432 for a true 3,303
   ==============================  ==========================================================

The channel figures come from ``make doppler-model`` over 16 draws of two
equal Rayleigh paths 250 samples apart. The spread of a reading comes from
the channel itself, because a block of 2^8 symbols holds only a few cycles
of a slow fade. A block of 2^6 symbols reads 45 Hz in 2K anywhere from 0 to
1,592, which is why ``DOPPLER_CFG.avg_log2`` resets to 8. Firmware that
needs a steadier class can average several readings.
6.6 Read-range anchor
---------------------

The centred range reaches only P/2 − Ng/2 past the middle of the guard, which
is 0.67·Ng at guard 1/4. A path switched on later than that after a path
centred in the guard would read P earlier, as a path before it. The range is
therefore anchored on the earliest held path once an extent is held. A new
path up to Ng after it then reads as a post-echo, and the wrap point of the
range lies in the middle of the spare part of P, (P − Ng)/2 from the anchor
path on one side and from the guard end on the other (Nu/24 at guard 1/4).
The main lobe of a 0 dB echo at exactly Ng spans a few taps and stays clear
of the wrap.

The anchor is held as a range start a, in the frame of the held edges, and is
moved into the frame of each new profile by 3·d thirds as the edges are
(section 6.4). It is decided after the edges of a profile that gives an
extent have been chosen, from the chosen first and last edges e_f and e_l,
the profile's own first edge o_f and the anchor path g = a + Nu/2 − ⌊3Ng/2⌋.
An edge is clear of the wrap when it lies at least 6 thirds (2 samples) inside
either end of the range, a + 6 ≤ e ≤ a + Nu − 7. After a restart the
anchor is first decided on the profile that ends the gathering of section
6.4, and the profiles before it are read over the centred range. A first
path that is in a fade on some of those profiles is then among the held edges.
Anchored on a later path instead, it would read P later than its place, as a
post-echo inside the guard, and no profile tells the two readings apart. The
rules are listed below in order of priority.

.. table:: Anchor rules

   ========  ==============================================  ==============================
   Rule      Condition                                       New range start
   ========  ==============================================  ==============================
   Set       No anchor yet, gathering done, e_f clear of     e_f − (Nu/2 − ⌊3Ng/2⌋)
             the wrap
   Earlier   e_f < g, e_f clear of the wrap                  e_f − (Nu/2 − ⌊3Ng/2⌋)
   Forget    o_f > g + 6 on ``forget`` profiles in a row,    e_f − (Nu/2 − ⌊3Ng/2⌋)
             e_f clear of the wrap
   Drift     e_l > a + Nu − 7                                e_l − (Nu − 7)
   Keep      Otherwise                                       a
   ========  ==============================================  ==============================

The absence count rises by one at each profile with o_f > g + 6 (saturating
at 255) and returns to 0 at any other profile that gives an extent and when
the anchor moves earlier or is forgotten. ``forget`` is ``i_tim_forget``.
Without an anchor, a first edge that is not clear of the wrap leaves the
range centred.

A path held inside the pre-range therefore moves the anchor earlier at once,
and the window follows by the timing loop or a jump (section 7.1). A fade of
the first path, however long the extent hold lets it go, leaves the anchor
where it is for ``forget`` profiles (128 symbols at the reset value of 64),
so that a first path that returns reads where it is and not as a post-echo
beyond the guard. A path that drifts towards the end of the range pushes the
anchor later only as far as needed to keep it 2 samples inside the end, so
the rule follows a path that moves by less than 2 samples per profile. A
sampling offset of 100 ppm moves the paths of 8K by about that much against
the taps, but at the reset ``forget`` the first path is forgotten and taken
again long before a later path nears the end of the range. A
tap in the first or last 2 samples of the range, where a path just beyond the
range would show its main lobe, never becomes the anchor. Profiles that give
no extent leave the anchor and the absence count alone. Reset, flush, a
timing report and an integer word clear the anchor with the held edges.

The taps of a profile reach the scan four clocks later than they would on
the centred range, because the range start is formed from the ``win_shift``
of the profile's descriptor, which arrives with its first tap.

6.7 Reading check
-----------------

A profile of period P allows more than one reading whenever the spread lies
between P − Ng and Ng. Two paths 250 samples apart in 2K guard 1/4 read
equally well as paths 432.7 samples apart in reverse order, and a first path
that was in a fade while the anchor was set leaves it on the wrong one. The
readings differ in their power-weighted mean delay by P times the share of
the power that crosses the wrap, and the correlator centroid of the
acquisition unit (acquisition datasheet, section 5.1) gives that mean delay
independently of the period. The anchor therefore moves to the reading
whose mean delay lies nearest the centroid.

While an anchor is held, every tap above the hold level of a profile that is
not held for a fade is gathered. Its weight w is its power scaled so that the
peak of the previous profile lies at 1023, saturating at 1023. The gather
holds the sums listed below, with u the tap position from the range start,
(p − a) mod Nu in thirds. A window move shifts p and a alike and leaves u
alone.

.. table:: Reading sums

   ======  =====  ===========================================================
   Sum     Bits   Content
   ======  =====  ===========================================================
   bins    25     Σ w in each of 64 bins of u, Nu/64 thirds wide
   total   31     Σ w
   moment  48     Σ w·u, added in two halves
   ======  =====  ===========================================================

A centroid c from the acquisition unit waits for the end of the next gathered
profile. If enough profiles have been gathered, the candidates are then
compared in one pass over the bins, one bin a clock and one clock more, and
the gather restarts. The gather also restarts when it reaches 2^(n+1)
profiles without a centroid (n = ``i_tim_read_log2``) and after every move of
this check, so that no gather mixes two readings.

The centroid is placed by the window of the last symbol it gathered, which the
profiles reach several symbols later. It is therefore held in the frame of the
latest profile. ``cdm_trk_centroid`` adds the step from the window shift W that
came with the centroid to the ``win_shift`` of the latest profile, taken
modulo Nu into [−Nu/2, Nu/2), and the comparison reads the held value when it
starts.

The first comparison after the anchor is set must come before the loops can
lock on a wrong reading, while the window still jumps onto the extent and the
Earlier rule still moves the anchor by a few thirds whenever the first tap of
a fading path wanders. The rules of the gather therefore change at the first
comparison, as listed below. A range start step counts as a jump when it
exceeds 12 thirds between two gathered profiles. The rule moves are summed
from the start of the gather, which bounds the error of the mean offset at 4
samples before the first comparison, well inside the margin.

.. table:: Gather rules

   ======================  ==========================  ==========================
   Event                   Before the first            From the first
                           comparison                  comparison on
   ======================  ==========================  ==========================
   Profiles to compare     2^(n−2), at least one       2^(n−1)
   Window jump             Gather and centroid kept    Gather restarts, waiting
                                                       centroid dropped
   Rule move of 6.6        Restart once the sum of     Restart
                           moves leaves ±12 thirds
   ======================  ==========================  ==========================

From the first comparison on, a jump or a rule move marks a change of the
channel, such as a path switched on, and a centroid gathered across it would
be compared with profiles of the new channel. The profile end is taken two
clocks after the anchor decision of the same profile, so that a restart from
that decision comes first.

A candidate is a bin b ≥ 1 that follows an empty bin b − 1, with power in some
bin before it, and whose run holds at least 1/32 of the gathered power. The
run of b is b and the occupied bins that follow it up to the next empty bin.
The share keeps a weak tap that the level lets through now and then from
taking the anchor. The share is taken over the run and not over bin b alone,
because the main lobe of a strong path can leave a weak tap in the bin before
its peak, and that tap would then bar the path from being a candidate. A
candidate is compared when its run ends, at the next empty bin or after the
last bin.

The reading of a candidate wraps the bins before b to the end of the range. It
fits the guard when the bins from b to the last occupied bin before it,
counted around the wrap, number at most 3Ng·64/Nu + 2. With B_b the total of
the bins before b, M the moment and S the total, the mean offset of the
candidate in thirds is (M + Nu·B_b)/S and that of the anchored reading (bin 0)
is M/S. The centroid lies at 3c + Nu/2 − ⌊3Ng/2⌋ − a = q·Nu + C from the range
start, with 0 ≤ C < Nu, where a is the range start of the last gathered
profile. The profile places the channel as a whole only modulo
P, while the centroid places it absolutely, so each distance is taken modulo
Nu into [−Nu/2, Nu/2) and the count of periods k_b that this removes is kept.
The distances are compared multiplied by S, so no divider is needed:

   D_b = \|(M + Nu·B_b − S·C) mod Nu·S\|.

The reading of bin b lies nearest the centroid when it is shifted by
(q − k_b) whole periods. The anchored reading keeps its distance D_0 only
when q − k_0 is 0. Otherwise it is itself a candidate, the whole channel
being a period away from where the window has put it, and the anchored
distance counts as infinite.

S is first shifted down to 15 bits, and M and every B_b with it, so that each
product is at most 16 by 16 bits. The true reading lies at a distance near 0
and a wrong one at min(s, 1 − s)·P, where s is the share of the power that
crosses the wrap between them. The nearest fitting candidate moves the
anchor when D_b + S·m < D_0, where m is ``i_tim_read_margin`` in thirds,
3 per sample in 2K and 12 per sample in 8K. The range start then moves by
(b + 1)·Nu/64 − (Nu/2 − ⌊3Ng/2⌋) + (q − k_b)·Nu, which places the first
tap of the chosen path inside the pre-range at its absolute delay, and the
Earlier rule of section 6.6 takes the anchor exactly to it at the next
profile. For bin 0 the range start moves by (q − k_0)·Nu alone. The timing
loop then jumps the window onto the new extent (section 7.1). Where no candidate fits, the held
taps allow a single reading and the check leaves the anchor alone.

The status below is reported in ``trk_status_t``.

.. table:: Reading status

   =============  ======  ===========================================================
   Field          Bits    Content
   =============  ======  ===========================================================
   read_valid     1       A centroid has arrived since the last restart
   read_moves     8       Anchor moves of this check, saturating at 255
   read_centroid  14      Last centroid, samples in the window frame
   =============  ======  ===========================================================

Reset, flush, a timing report and an integer word clear the gather, the
status and the waiting centroid, and return the gather to its rules before
the first comparison.

7. Loop filters and lock detectors
==================================

7.1 PI filter
-------------

Every loop takes one error e per update and keeps a ramp accumulator R and
an integrator I, both with 8 fraction bits below the output LSB:

   R ← R + e·2^(8−kr),  I ← I + e·2^(8−ki) + R,  u = (I + e·2^(8−kp)) / 2^8,

where kp, ki and kr are the shifts of the active gain set. Each product
e·2^(8−k) and the output are rounded towards minus infinity, and a shift of
15 turns its term off. Each loop uses the acquisition gains (``acq_kp``,
``acq_ki``, ``acq_kr``) until its own lock detector sets and the tracking
gains (``trk_kp``, ``trk_ki``, ``trk_kr``) while it is set, apart from the
re-acquisition of section 7.9. R saturates at
±(2^30 − 1) and I at ±(2^31 − 1). With kr = 15, R stays 0 and the filter is
the plain PI filter. The reset values turn the ramp term on for the carrier
loop only (section 7.4).

R is left unchanged by the first three updates after a start (section 7.3)
and after every update at which the detector clears lock (section 7.2). A
hold of section 7.5 does not count as such a fall. An error comes from the
pilots of two windows, and the output of the first update acts from the
window two symbols after its pass, so the first error that sees that output
in both windows is the fourth. The errors before it carry the residual that
acquisition left, or the frequency step that cleared lock, and R would take
either for a ramp.

The timing loop drives all terms with 0 when its error is within one sample
(\|e\| < 16), so a window that sits between two whole-sample positions stays
put instead of toggling. Its lock detector sees every error of an extent
that leaves the guard (section 7.1) and an error of 0 for an extent that
fits it.

The outputs are used as follows.

.. table:: Loop outputs

   ========  =============  ====================================================================
   Loop      Update         Output
   ========  =============  ====================================================================
   Carrier   Every pass     u in NCO word LSB, subtracted from the acquisition words
   Sampling  Every pass     u in sampling word LSB, saturated to 16 bits
   Timing    Every profile  u in 1/16 sample, added to the residue R
   ========  =============  ====================================================================

The window moves by m = round(R/16) samples, limited to
±``i_tim_max_step``. R then becomes R − 16·m, limited to −8 to +7, so a
move cut short by the limit cannot wind up the residue.

The first timing error after a restart, which comes from the profile that
ends the gathering of section 6.4, is handled apart. Acquisition leaves
the window up to (1 − f)·Ng/2 early, and the step limit alone would take
about a hundred symbols to pull it in. So the window moves at once by the
whole error, round(e/16) samples limited to ±Ng/2, the residue is cleared
and the error does not enter the filter or the lock detector. Profiles of
windows cut before that move took effect would read it a second time and
are dropped. The window is on time from the next profile on, and the lock
detector needs ``lock_count`` more profiles.

A later profile makes a jump in the same way when its extent no longer fits
the guard and the step limit would be too slow to bring it back. This
happens when a path appears while the loop is locked, for instance an echo
of a single-frequency network that is switched on, or when a path was in a
fade through the whole gathering. The profile jumps when both conditions
below hold for its chosen edges (section 6.4), in thirds of a sample:

* the extent leaves the guard, v_first < Nu/2 − ⌊3Ng/2⌋ or
  v_last > Nu/2 + ⌊3Ng/2⌋, which puts the first path before the window
  start or the last one more than Ng after it,
* the move is beyond the step limit, \|v_first + v_last − Nu\| >
  6·``i_tim_max_step`` + 3.

The window then moves by round(e/16) samples limited to ±Ng/2, the residue
is cleared, the error enters neither the filter nor the lock detector, and
the profiles of windows cut before the jump took effect are dropped. The
timing lock bit is left as it was. The profile that shows the new path clears
the guard fit of section 7.2, which lowers ``o_lock`` until a profile of the
moved window fits again.
A jump acts from the third window after the last window of the profile that
shows the new path, as a first move does, and every other move keeps the
step limit. The rotator turns every carrier back to W = 0 (section 4.2), so
the estimator's stored pilots and the carrier and sampling errors do not
see the jump, and the estimator takes the centre of its frequency
interpolator from the W of the profile's own window.

Only paths inside the read range are seen where they are. Once the anchor
is set (section 6.6), a path switched on up to Ng after the first path reads
as a post-echo at every guard, and the jump centres both. A path switched on
before the first path is seen where it is up to (P − Ng)/2 before it.
Earlier paths, beyond both the pre-range and the guard, alias to the end of
the range.

The timing loop is stable for kp ≥ 1 (a gain of 1/2 or less) with ki off.
At kp = 0 (a gain of 1) the one-profile delay of the profile stream puts the
loop pole on the unit circle, and the window can cycle around the middle.
A move acts on the profile after next, so the window position x follows
x(n) = x(n−1) − u(n−2). With the integral term on, the characteristic
polynomial is z³ − 2z² + (1 + Kp + Ki)·z − Kp with Kp = 2^-kp and
Ki = 2^-ki, and the loop is stable only for Ki < Kp·(1 − Kp), which is
ki ≥ 3 at kp = 1 and ki ≥ kp + 1 above it. This ignores the dead band and
the rounding to whole samples. The largest root at some settings is listed
below.

.. table:: Largest root of the timing loop

   ====  ======  ======  ======  ======  ======  ======
   kp    ki off  ki 2    ki 3    ki 4    ki 5    ki 6
   ====  ======  ======  ======  ======  ======  ======
   1     0.707   1.000   0.846   0.858   0.933   0.968
   2     0.500   1.047   0.945   0.876   0.827   0.918
   3     0.854   1.083   1.010   0.969   0.947   0.936
   ====  ======  ======  ======  ======  ======  ======

Inside the dead band both terms are driven with 0, but the integrator keeps
its value and goes on moving the window at its own rate, so the integral
term suits only a window that drifts. These settings stay legal, keeping the
timing gains inside the stable range is left to firmware, and the reset
gains have ki off.
The ramp term of the timing loop resets off and was not analysed. The
stable gains of the carrier and sampling loops are given in section 7.7, and
these loops were simulated at the reset gains only.

7.2 Lock detector
-----------------

Each detector filters its error as f ← f + (e − f)·2^-m at every update,
with m = 2 while the detector is unlocked. While locked, m is
``window_log2`` of ``i_car_det`` and ``i_sam_det`` (4 at reset) for the
carrier and sampling detectors and stays 2 for the timing detector. With
accumulation on, the locked filter runs from the hand-over and takes the
accumulated error (section 7.8). The
shift is taken from the lock bit before the update, and the division is an
arithmetic shift. While unlocked the detector counts consecutive updates with
\|f\| ≤ ``lock_thr`` and sets lock when the count reaches ``lock_count``.
While locked it clears lock at the first update with \|f\| > ``lock_thr``.

The short filter decides lock, so the first lock comes as soon as the
residual has settled. The long filter holds it, so that the phase changes
of the channel itself (section 7.6), which average out over many symbols,
do not clear it. The units of the errors and thresholds are below.

.. table:: Error and threshold units

   ========  ====================================  ================  =========================
   Loop      Error and threshold unit              Reset threshold   Meaning of the reset value
   ========  ====================================  ================  =========================
   Carrier   2^-16 turn per symbol                 1024              About 0.0125 spacings
   Sampling  2^-24 turn per carrier per symbol     512               About 24 ppm
   Timing    1/16 sample                           16                One sample
   ========  ====================================  ================  =========================

The filtered error relates to the residual offsets as follows. The carrier
residual is ε + w_nco/2^16 spacings, where ε is the offset of the received
signal (positive above its nominal frequency) and w_nco the NCO word, and an
error e means a residual of e·2^-16·Nu/(Nu + Ng) spacings. The reset
threshold is therefore 0.0125 spacings at guard 1/4 and 0.0152 at guard
1/32. When the ADC clock runs p ppm fast, the sampling word settles at
w_sfo = −p·10^-6·2^24, the residual is −(p·10^-6 + w_sfo·2^-24), and an error
e means a residual of e·2^-24·Nu/(Nu + Ng). The reset threshold is therefore
24.4 ppm at guard 1/4 and 29.6 ppm at guard 1/32. The timing threshold is
the distance of the extent middle from Ng/2, and it applies only while the
extent leaves the guard. An extent that fits the guard feeds the timing
detector with 0, so timing lock means that the window holds every measured
path, and a window that is still moving towards the middle at the step
limit, after an echo has gone, keeps its lock.

An error that steps from near zero to twice the threshold and stays there
takes the locked filter of the carrier or sampling detector over the
threshold at its 11th update. From a filter that sits at the opposite
threshold it takes the 18th. These counts hold for any threshold of 512 or
more, and the timing detector, with m = 2, takes the third and the fourth.
The timing detector measures the distance of the extent middle from Ng/2,
not whether the window is free of intersymbol interference. A separate guard
fit flag (``tim_fit`` of section 9) does that, and the lock state machine
gates ``o_lock`` with it (interface specification, sections 8.2 and 8.4). A
path causes no intersymbol interference while its delay in the frame of its
window lies from 0 to Ng. In the positions of section 6.3 that is v from
Nu/2 − ⌊3Ng/2⌋ to Nu/2 + ⌊3Ng/2⌋ thirds, the bounds of the jump test of
section 7.1. The fit is set when the profile's own first and last edges
(section 6.4), the smallest and largest v of its taps at or above the extent
level, lie inside these bounds widened by 6 thirds (2 samples):

   Nu/2 − ⌊3Ng/2⌋ − 6 ≤ v_first,  v_last ≤ Nu/2 + ⌊3Ng/2⌋ + 6.

The margin holds the main lobe of a path that sits exactly on an end of the
span, whose edge tap lies 2 thirds beyond it, and the dead band of section
7.1, which lets a settled window sit up to one sample from the middle. A 0 dB
echo at exactly Ng therefore fits once the window is centred.

The held edges are not used. A held edge stands for a path that may have
gone, and the window moves away from a path that has gone, so a held edge
would clear the fit after a switch-off, when the window is free of
interference. A path that fades below the level drops out of the judgement
until it returns, and it adds little interference meanwhile. The latest
profile is the last one whose own edges the loops take, that is a profile
with a tap at or above the level, outside a fade hold and accepted (sections
6.3, 7.3 and 7.5). The gathering profiles after a restart count. Any other
profile leaves the fit alone, and reset, flush, a timing report and an
integer word clear it. The fit changes 10 clocks after the last tap of the
profile, a few clocks before its error and extent are output, and the timing
of the lock output that follows it is given in the interface specification,
section 8.4.

A path switched on outside the span clears the fit on the first profile that
shows it. The jump of section 7.1 moves the window, the profiles of windows
cut before the jump are dropped and leave the fit clear, and the first
profile of the moved window sets it again.

An error of a carrier or sampling residual reaches the detector about 6,450
clocks after the end of its window in 2K and 29,200 in 8K (the FFT pre-pass
latency and the pilot sums), so the lock bit falls at most 19.1 symbol
periods after a residual of twice the threshold begins, and at most 12.1
from a filter at zero. The test ``trk_lock`` drives one detector with m = 2
throughout and checks that lock falls exactly at the first filtered update
above the threshold (section 12). The tests ``trk_loops`` and ``trk_fade``
check both filters of the carrier and sampling detectors against their
models.

7.3 Start and restart
---------------------

Reset, flush, ``i_timing_valid`` and ``i_int_valid`` clear all three loops
(ramp accumulators, integrators, residue, filtered errors, lock bits and
outputs). The carrier and sampling loops stay idle until an integer word has
arrived, because
before the integer search the pilots sit on the wrong bins. After the
integer word has been sent to the front end, an error is taken only from a
pass whose previous symbol started its window after that send, and a
profile only from a symbol that did. Profiles are ignored until the integer
word has arrived as well.

7.4 Reset gains
---------------

The reset values of ``CAR_GAIN`` are acquisition shifts of 2, 2 and 5 and
tracking shifts of 4, 5 and 10 (kp, ki, kr). The narrow tracking set keeps
the word on the mean frequency of the signal while the common phase of each
symbol moves with the channel, which the accumulated phase of section 4.3
removes (section 7.6). Section 7.7 gives the dynamics of the carrier loop at
these values. ``CAR_LOCK`` resets to a threshold of 1024 and a count of 24.
The count keeps the acquisition gains on until they have settled (24
symbols, section 7.7), so that the ramp accumulator holds the drift that was
present from the start, or nothing after a carrier step, when the tracking
set takes over. That set corrects the accumulator about thirty times more
slowly. ``SAM_GAIN`` resets to
acquisition shifts of 2 and 2 and tracking shifts of 3 and 4 with the ramp
term off, and ``SAM_LOCK`` to a threshold of 512 and a count of 8. Its lag on a clock ramp of 0.08 ppm per symbol is about
1 ppm (``trk_loops``), far inside its threshold of 24 ppm. ``TIM_GAIN`` keeps
the integral and ramp terms off, so the window follows the error with a gain
of 1/2 while acquiring and 1/4 when locked. The timing lock threshold resets
to 16 (one sample), the width of the dead band, because a settled window can
sit up to one sample from the ideal middle.

7.5 Fade hold
-------------

Each clean pass (one whose increment counts, section 4.3) is also tested
for signal. The products z_p of the upper and the lower half of the band are
summed apart, as for the sampling error, and the pass carries signal when

   \|Z_upper\| + \|Z_lower\| ≥ Σ_p \|z_p\| / 2.

Every magnitude in the test is taken as max(\|re\|, \|im\|) + min(\|re\|,
\|im\|)/2, which reads up to 12 % high, so both sides carry the same bias.
With signal the products of one half share a phase and the ratio of the two
sides is close to 1. With noise alone the sums grow only as the square root
of the pilot count, and the ratio averages 0.23 in 2K and 0.12 in 8K. The
halves keep a sampling offset from cancelling the sums, because 100 ppm
turns the edge pilots of 8K guard 1/4 by 2.7 rad per symbol. The test
compares one pass with itself, so it needs no running level and does not
depend on the AGC gain, which climbs while the signal is gone.

A pass without signal gives no loop error. Two such passes in a row start a
hold, because a single one also occurs when one path of a fast-fading
channel passes through a deep fade. While the hold lasts:

* the carrier and sampling loops take no error, so their ramp
  accumulators, integrators, outputs and front-end words keep their values,
* profiles give neither a timing error nor an extent, and the scan keeps the
  peak of the last profile before the hold, so the window stays where it is
  and the first profile after the hold is read against the channel,
* the three lock bits are held clear, so ``o_lock`` falls.

The hold ends after two clean passes in a row with signal, and the pass
after them is the first update. Profiles count again from the symbol four
after the pass that ended the hold, because the estimator builds each
profile from the pilots of the six symbols before it. Each loop then
resumes from its held R and I with the acquisition gains and sets lock
again after ``lock_count`` updates under its threshold. Reset, flush, a
timing report and the integer word end a hold. The common phase c_s is not
held.

7.6 Channel variation
---------------------

The carrier error is the common phase increment of the pilots, so it also
carries the phase change of the channel itself, from the Doppler of each
path and from the phase noise of the transmitter and tuner oscillators.
Neither is a frequency offset of the signal. A Doppler spread is centred on
the carrier and a Wiener phase has no mean frequency, and the accumulated
phase c_s of section 4.3 already removes the common phase of every symbol
whatever its cause. The carrier loop is therefore meant to hold the mean
frequency and to leave the symbol-to-symbol phase to c_s.

Three measures serve this. The products z_p are summed over the pass before
the angle is taken, so every pilot counts with its power and the pilots of
a path in a fade add little to the error. The tracking gains of section 7.4
average the error over a few tens of symbols, so the word moves little with
the phase of the channel. The locked detector filter of section 7.2 averages
over 16 updates, so the phase excursions of a few symbols do not clear lock.
The first lock is still decided by the filter of 1/4, and the acquisition
time is unchanged.

What is left is the slow part of the channel phase. The power-weighted
phase change of two Rayleigh paths, averaged over 16 to 64 symbols, is not
zero but wanders with the fading, by up to some tenths of the Doppler
frequency, and this wander looks to the loop and to the detector like a
carrier offset that comes and goes. The detector cannot tell it from a real
carrier step of the same size, which must clear lock. At 100 Hz in 2K the
wander reaches the reset threshold for some channel draws, and at 180 Hz in
2K and 45 Hz in 8K it reaches it in most, so lock at these Doppler
frequencies can fall and set again at the reset settings (section 12). The
accumulated errors of section 7.8, with the settings of the Doppler classes
of the interface specification (section 8.7), hold lock there in the loop
model, and at 100 Hz in 2K in the run of section 12. Phase noise of 2 Hz
linewidth turns the common phase by 3.4° RMS per symbol in 2K and 6.8° in
8K and stays well inside the threshold.

The loop model (``make doppler-model``) draws two equal Rayleigh paths 250
samples apart from the testbench's sum of sinusoids at 30 dB C/N, over 16
draws of 1,500 symbols, and gives the RMS of the angles below in carrier
spacings. Summing the complex products over W symbols before the angle is
taken beats averaging the per-symbol angles, most of all at short W.

.. table:: Wander of the carrier error under two Rayleigh paths

   ==============  ==========  ===========  ===========  ============  ============
   Channel         Per symbol  Sum of 16    Angles of    Sum of 256    Angles of
                                            16                         256
   ==============  ==========  ===========  ===========  ============  ============
   2K, 100 Hz      0.0115      0.0073       0.0092       0.0034        0.0038
   2K, 180 Hz      0.0215      0.0115       0.0146       0.0051        0.0056
   8K, 45 Hz       0.0214      0.0115       0.0146       0.0050        0.0056
   ==============  ==========  ===========  ===========  ============  ============

Against the reset threshold of 0.0125 spacings no detector of 16 updates
holds 100 Hz, and at 180 Hz the threshold must be wider. Section 7.8 gives
the accumulated errors that the Doppler classes of the interface
specification (section 8.7) use.

At 446 Hz, the Doppler bound of the slanted pilot grid in 2K guard 1/4 at
8 MHz, the pilot sum turns by an RMS 5,650 error LSB (31°) per symbol
(``top_2k_rayleigh_nyquist``) and the carrier detector does not hold lock.
In that test ``o_lock`` does not rise within 150 symbols, the block does not
hang, and of 61 packets 50 are flagged and none is wrong.
The timing detector does not set either, because the time-interpolated
pilot grid of the profile carries aliased images of the paths at this
Doppler. The extent hold keeps the images as well as the paths, so the span
reads 592 samples against the true 251 for long stretches and jumps between
150 and 592 as the images come and go.

7.7 Carrier loop dynamics
-------------------------

The carrier error measures frequency, not phase. The NCO word changes at
the window end, so the increment of pass s spans the second half of window
s − 1 at the residual ρ of that window and the guard and first half of
window s at the residual of window s:

   e_s = 2^16·(ρ_{s−1}·Nu/2 + ρ_s·(Ng + Nu/2))/Nu,  ρ_s = ε_s + w_s·2^-16,

with ε the offset of the signal and w_s the NCO word of window s in
spacings. The output u_s of pass s is subtracted from the word of window
s + 2 (section 8).

A PI filter on a frequency error makes a type-1 frequency loop. It removes a
step of the offset in full, but a ramp of r spacings per symbol leaves a
steady lag of r·Nu/((Nu + Ng)·2^-ki) spacings, which is 3.2·r with the
acquisition gains and 25.6·r with the tracking gains at guard 1/4. Against
the lock threshold of 0.0125 spacings that PI filter would hold lock through
ramps of 4.9·10^-4 spacings per symbol only, and a ramp of 0.0025 would
leave a lag of 0.008 spacings with the acquisition gains. The ramp term is a second integrator in
the loop and makes it type 2, so the steady lag on a ramp is zero and R
settles at r·2^24. A PI filter driven by the accumulated phase c_s would be
the same type-2 loop, because both of its terms would then act on the sum of
the errors, but kp and ki would take new meanings and new values. The ramp
term keeps the PI filter and its reset gains and adds one gain to each set.

The roots of the closed loop at the reset gains are listed below. Damping is
that of the root of largest magnitude, and the step and settling figures are
for a step of the offset with that gain set alone.

.. table:: Carrier loop at the reset gains

   ================  =======  ========  =======  =========  ===============  ================
   Gain set          Guard    Largest   Damping  Overshoot  Settling to 1 %  Lag on a ramp r
                              root
   ================  =======  ========  =======  =========  ===============  ================
   Acquisition       1/4      0.850     0.76     24 %       24 symbols       0
   Acquisition       1/32     0.876     0.67     28 %       38 symbols       0
   Tracking          1/4      0.982     0.53     28 %       226 symbols      0
   Tracking          1/32     0.985     0.48     31 %       250 symbols      0
   PI, acquisition   1/4      0.701     1        2 %        14 symbols       3.2·r
   PI, tracking      1/4      0.962     1        0          118 symbols      25.6·r
   ================  =======  ========  =======  =========  ===============  ================

The last two rows are the same gain sets with the ramp term off. The same
equations hold for the sampling loop. Over the four guards both loops are
stable for kp from 1 to 15 with ki from 1 to kr − 1, or ki from 1 to 14 with
the ramp term off, and roots come close to the unit circle near the ends of
these ranges. A kp or ki of 0, and a ki of kr or more with the ramp term on,
make the loop unstable. These values are legal, and keeping the gains inside
the stable range is left to firmware.

A ramp that starts while the loop is locked raises the residual to a peak
of 15.1·r at guard 1/4 and 17.4·r at guard 1/32, after which it returns to
zero. The tracking gains therefore hold lock through a ramp that starts
under lock up to 8.3·10^-4 spacings per symbol at guard 1/4 and 8.7·10^-4 at
guard 1/32, 1.7 times the rate of the PI filter alone. The tracking set is
slower than the one it replaced (largest root 0.968), which is the price of
a word that stays on the mean frequency under Doppler and phase noise. A ramp that is already
there during acquisition is taken up by the acquisition gains, and lock then
holds with no lag whatever the rate. In ``top_2k_drift`` a ramp of 0.0025
spacings per symbol is followed with lock held over 60 symbols (section 12).

Lock can set before R has reached the ramp when acquisition leaves a
residual of the opposite sign to a fast ramp, because the residual then
passes through zero. The tracking gains take the rest of the ramp up more
slowly, and lock can fall once before it sets for good. The step that the
first updates see is kept out of R by the wait of section 7.1.

7.8 Accumulated errors and hand-over
------------------------------------

Under Doppler the per-symbol error follows the power-weighted frequency of
the paths (section 7.6). With ``acc_log2`` a above 0, the carrier and
sampling loops therefore take their tracking errors from sums accumulated
over the passes that the loop takes:

   A ← A + (S − A)·2^-a,

where S is the sum of the pass. The carrier loop keeps one such sum of all
products z_p, and the sampling loop one of each half-band sum of section
6.2, with its own a. The locked carrier error is the angle of A, and the
locked sampling error the quotient of section 6.2 on the angles of the two
accumulated halves. Every pass forms the next A as a candidate, and the
candidate is kept only when the loop takes the pass, so passes without
signal or after a sequence break do not enter it. Reset, flush, a timing
report and the integer word clear the sums. The leak has the angle of a
plain sum over the last 2^a passes with an exponential weight, and a = 0
gives S itself.

The acquisition gains keep the per-symbol error, so acquisition time does
not change. The detector is in one of three states, as listed below.

.. table:: Detector states with accumulation

   ===========  ========================  ===========================  ===================================
   State        Gains and error           Detector filter              Leaves to
   ===========  ========================  ===========================  ===================================
   Acquire      Acquisition, per symbol   2^-2 on the per-symbol       Settle after ``lock_count`` updates
                                          error                        under the threshold
   Settle       Tracking, accumulated     2^-m on the accumulated      Locked after 2^(a+1) updates, or
                                          error                        Acquire at the first over the
                                                                       threshold
   Locked       Tracking, accumulated     2^-m on the accumulated      Acquire at the first over the
                                          error                        threshold
   ===========  ========================  ===========================  ===================================

Only the locked state sets the lock bit, so first lock waits for the
settling updates. At the hand-over, the update that leaves Acquire, the
integrator is loaded with

   I ← Ī + e_A·2^8,

where e_A is the accumulated error of that update and Ī the mean of the
integrator, kept as Ī ← Ī + (I − Ī)·2^-a after every update. The
proportional term of that update is dropped, because it came from the
per-symbol error. The acquisition gains have made the word follow the
channel, so Ī is the mean word over the window of the sums, and e_A the
power-weighted residual that remains at that mean. The detector filter
starts from e_A, so a residual that is already over the threshold sends
the detector back to Acquire at the next update. The hand-over also clears
the ramp accumulator R. Under Doppler the acquisition gains fill R with the
rate of the wander, and a tracking set with its ramp term off would keep
adding that rate, which in the loop model walked the word 0.1 spacings off
within a few tens of symbols. A fall from Settle or Locked restarts the ramp
wait of section 7.1, and a fade hold returns the detector to Acquire.

A tracking set with the ramp term off is a type-1 loop, so a carrier ramp
of r spacings per symbol that persists after the hand-over leaves a lag of
r·Nu/((Nu + Ng)·2^-ki) spacings, 205·r at ki = 8 and guard 1/4. Against the
moderate threshold of 0.019 spacings this holds drift up to about 9·10^-5
spacings per symbol (0.4 Hz per symbol in 2K at 8 MHz).

With a = 0 the detector goes from Acquire straight to Locked, the errors
stay per symbol, and the loop behaves as sections 7.1 and 7.2 describe.
The settings that the interface specification gives for each Doppler class
(section 8.7) were chosen with the loop model, which confirms the wander
figures of section 7.6.

7.9 Re-acquisition after a reading move
---------------------------------------

A move of the reading check (section 6.7) means that the windows before it
were placed on the wrong reading. A path then lay outside the window, so the
carrier and sampling errors of those windows carried intersymbol
interference, and a locked loop has followed them on its tracking gains for
as long as the wrong reading lasted. On a start that acquisition reads on the
Nu/3 image this is every window from the first move of section 7.1 to the
check, and the tracking gains would take many tens of symbols to remove the
offset that the word and R have taken up.

After a move the carrier and sampling loops therefore wait until the guard
fit of section 7.2 has fallen and risen again, which shows that a profile of
a window placed on the new reading holds every path. Each loop then clears R
and takes its next ``lock_count`` updates with the acquisition kp and ki.
The tracking kr is kept, so R does not take up the wander of a fading
channel. The lock bit and the detector are left alone, so a held lock stays
up, and with accumulation on these updates take the per-symbol error while
the detector keeps the accumulated one. A further move starts the wait again.
Reset, flush, a timing report and an integer word cancel the wait. The
timing loop is not affected, because the jump of section 7.1 already places
the window.

The wait ends without a re-acquisition when the fit is still set at the
fourth profile after the move that is taken for the fit (a latest profile of
section 7.2). A move leaves the window where it was until the timing loop jumps, and
a window that fits the guard on the new reading has held every path before
the move as well, so the loops have followed clean errors and keep tracking.
Four profiles are allowed rather than one, because a path in a fade drops out
of the fit and can hide the fall for a profile or two. Profiles held for a
fade do not count. Once the fit has fallen the wait lasts until it rises,
however long that takes, because ``o_lock`` stays low while the fit is clear
(section 7.2). A later fall of the fit for another cause therefore starts no
re-acquisition.

The unit reports the re-acquisition in ``reacquiring`` of its status (section
9), and the lock state machine does not enter LOCKED from SYNC while it is
set (interface specification, sections 8.2 and 8.4). The flag is set from the
first fall of the fit after a move, and each loop keeps it set for
``lock_count`` + 7 updates from the rise that starts its re-acquisition. The
7 updates after the acquisition gains are one for the word to reach a window
and six for that window to pass through the channel estimator, whose estimate
of symbol t takes pilots up to three symbols before and after it. A further
move loads the count again, and reset, flush, a timing report and an integer
word clear it.

The test ``trk_loops_reacquire`` checks the lock bit, integrator, output and
``reacquiring`` of the filter against the loop model through re-acquisitions
given with an error, while an update is under way, while locked and while a
step clears lock. It also drives the wait of ``cdm_trk_reacquire`` with moves,
clears, fit levels and profiles and checks its re-acquisitions and report
against the rule above, slot by slot. The cases are a fall at the first and
at the fourth profile, a fit held through four profiles with a later fall and
rise, a move while the fit is low, a long fall, a second move, slots without
a profile and clears before and after the fall.

8. Front-end words
==================

The NCO word is the sum of the fractional word of the last timing report,
the integer word of the last ``i_int_valid`` and the carrier loop output,
saturated to 24 bits. The sampling word is the sampling loop output. Both
are sent at a window end when they differ from the words last sent, each
with a one-clock update strobe, so the front end sees at most one update of
each per symbol. The error of symbol s is ready long before the end of the
window of symbol s + 1, so it reaches the front end at that window end and
first acts on the guard and window of symbol s + 2. The words, and the
``NCO_WORD`` and ``SFO_WORD`` registers that show them, therefore change at
most once per symbol. ``o_nco_mode`` is the mode of the last timing report. ``o_sfo_update`` also pulses in the first
clock after reset or flush, when the word is 0.

The front-end words meet the ranges that the loops need, as the table below
shows.

.. table:: Word ranges against the front end

   ===========  ==================================  =============================  ======================================
   Word         Range                               Step                           Need
   ===========  ==================================  =============================  ======================================
   NCO          ±128 carrier spacings               2^-16 spacing                  ±8.5 spacings in 2K and tuner drift
   Sampling     ±1953 ppm                           0.06 ppm                       ±100 ppm
   ===========  ==================================  =============================  ======================================

A step of 2^-16 spacing leaves a residual offset below 8·10^-6 spacing,
which turns the common phase by less than 0.004° per symbol and adds no
measurable intercarrier interference. A step of 0.06 ppm leaves at most
0.03 ppm, which turns the edge carrier of 8K by less than 0.05° per symbol,
drifts the window by less than 0.0004 samples per symbol and puts its
intercarrier interference below −100 dB. Both lie far inside the NCO line
(−75 dB) of the numeric budget.

9. Status
=========

``o_status`` holds the fields below, each updated when its value changes.

.. table:: Status fields

   =========================  =============================================================
   Field                      Value
   =========================  =============================================================
   car_lock, sam_lock,        Lock bits of the three detectors
   tim_lock
   tim_fit                    Guard fit of the latest profile (section 7.2)
   reacquiring                The carrier or sampling loop re-acquires after a reading move
                              (section 7.9)
   car_error, sam_error,      Last error of each loop, in the units of section 7.2
   tim_error
   car_integ, sam_integ,      Integrators, with 8 fraction bits below the output LSB
   tim_integ
   win_shift                  W of the next window
   extent                     ``o_extent``
   nco_word, sfo_word         Words last sent to the front end
   doppler_valid              A Doppler block has ended since the last clear
   doppler_spread             Doppler readout of the last block (section 6.5)
   =========================  =============================================================

The ramp accumulators are not reported.

10. Reset, flush and errors
===========================

``i_rst_n`` low and ``i_flush`` high have the same effect. They clear the
count, the window phase, W, ``seq``, c_s, the pilot history state, the queue,
the loops, the extent and the words. The unit takes a sample, a bin or a tap
in the first clock after them. RAM contents are left alone and are never
used before they are written again.

Assertions report baseband strobes, bins or taps on consecutive clocks, a
queue overflow, rotated carriers closer than 32 clocks, more than 255 pilots
in a pass, a symbol position outside its period, a front-end update away
from a window end, a window move beyond half the guard, a move other than
the first or a jump beyond the step limit, a held first edge after the
held last edge, and an anchor lost without a restart. A queue overflow means that the carrier pass started
long before the pre-pass ended, which the FFT never does.

11. Memories
============

The memories are listed below.

.. table:: Memories

   ==================  =========  ================  ===================================
   Memory              Size       Wrapper           Use
   ==================  =========  ================  ===================================
   Pilot history       256 x 32   ``cdm_ram_1r1w``  Rotated pilots of the previous pass
   Carrier queue       4 x 61     ``cdm_fifo``      Carriers waiting for c_s
   ==================  =========  ================  ===================================

12. Measured results
====================

The test ``trk_window`` feeds a counting baseband stream and checks every
window beat, first flag and descriptor field against a model of the window
rule in its generator. It covers a timing count in the past, a timing change
that abandons a window, the integer word, a flush in mid-stream and 8K
windows after it. All 39,840 beats, 14 windows, the NCO updates at window
ends with their words and the two sampling-word pulses match.

The test ``trk_rot`` drives 14 symbols of 2K guard 1/8 through an echo of
0.5 at 40 samples and AWGN at 40 dB, with a common phase drift of 0.37 rad
per symbol and an extra 5° on symbol 6 only. From symbol 10 the drift
rises by 0.8 rad per symbol, as a step of the carrier offset would turn it. The window moves 1 sample
earlier at symbol 9 and 3 samples at symbol 11 (``win_shift`` 1 and 3), and
the pre-pass of symbol 4 is widened. Every carrier pass starts right after
its pre-pass, and the pre-pass after every odd symbol follows the last
carrier bin by 2 clocks, so late carriers still leave while the next c_s is
formed. The bins come from numpy FFTs of the time-domain windows, and the
numpy model applies the centred ramp and the accumulated phase, and forms
the smooth phase and the bend of section 4.4 in floating point. The test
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
   Bend b_s against the model, worst symbol                    0.012°       0.05°
   Rate of the smooth phase against the drift, last symbol     0.06°        1°
   Extra 5° of symbol 6 in the bend                            5.03°        5 ± 0.3°
   Move of the bend a symbol from symbol 9 on, worst           0.10°        0.3°
   ==========================================================  ===========  ===========

The residual phase is measured against the channel seen on the first
symbol. It stays flat through the 5° step and through both window moves.
The drift goes to the smooth phase from the second symbol on, so the bend
holds near 21° and moves only by the 5° of symbol 6 and the small pull of
that symbol on the rate. The step of symbol 10 departs from the rate by 46°,
so the smooth phase takes it in that pass and the bend stays within 0.1° of
20.2° to the end. The rate in the table is taken on the last symbol against
the drift after the step.

The test ``trk_loops`` closes the carrier and sampling loops over synthetic
pre-pass bins in 2K guard 1/4. The testbench turns the pilots of every window
by the carrier and sampling offsets left over by the words in effect at that
window, through a random static channel and AWGN at 20 dB per cell, and
rounds them to integers. The offsets are 3.0287 spacings and 37 ppm, with
acquisition words that leave 0.0093 spacings, and from window 160 they ramp
by 2·10^-4 spacings and 0.08 ppm per symbol, over 230 windows in all. From window 32 the timing loop
receives profiles of a path 150 samples into the window and moves the window
106 samples earlier in its first move, so the rotated pilots must keep the
move out of the errors. The generator runs the same closed loop in floating point
with the filters of section 7 and no window moves, and the check compares
the words of every window, the lock windows and the settled words against
it. ``trk_loops_8k`` runs the same in 8K guard 1/32 with −5.0213 spacings,
90 ppm and a first move of 88 samples, over 200 windows. Both run at the
reset gains and lock settings of ``CAR_GAIN``, ``CAR_LOCK``, ``SAM_GAIN``
and ``SAM_LOCK``. The results are below.

.. table:: Results of trk_loops and trk_loops_8k

   =================================================================  ===========  ===========  ===========
   Figure                                                             2K           8K           Limit
   =================================================================  ===========  ===========  ===========
   NCO word against the model, worst window                           2 LSB        1 LSB        16 LSB
   Sampling word against the model, worst window                      1 LSB        1 LSB        8 LSB
   Carrier lock window (model)                                        28 (28)      28 (28)      ±2 windows
   Sampling lock window (model)                                       12 (12)      17 (17)      ±2 windows
   NCO word against the true offset, windows 120 to 159, mean         0.5 LSB      0.0 LSB      16 LSB
   NCO word against the true offset, windows 120 to 159, RMS          8.2 LSB      5.4 LSB      --
   Sampling word against the true offset, windows 120 to 159, mean    −0.4 LSB     −0.1 LSB     8 LSB
   Sampling word against the true offset, windows 120 to 159, RMS     12.1 LSB     1.3 LSB      --
   NCO lag on the ramp, last 20 windows                               141 LSB      214 LSB      --
   Sampling lag on the ramp, last 20 windows                          −19 LSB      −18 LSB      --
   =================================================================  ===========  ===========  ===========

An NCO error of 8 LSB is 1.2·10^-4 spacings, and a sampling error of 12 LSB
is 0.7 ppm. The ramp starts under lock, so the narrow tracking set takes it
up over about 200 windows (section 7.7), and the ramp of 2·10^-4 spacings
per symbol still leaves 141 LSB (0.0022 spacings) in 2K and 214 LSB in 8K
at the end of the run, far inside the threshold.

The test ``trk_lock`` drives one loop filter, with the filter of 1/4 in both
states, with error sequences at gain shifts of 2, 2 and 5 and 3, 4 and 7, a
threshold of 512 and a count of 8. It compares the lock bit, integrator and
output of every update with a model of section 7, including the ramp wait
after each fall, and checks that lock falls at, and only at, the first
update whose filtered error is above the threshold. The updates from each step to the fall of lock are
below.

.. table:: Results of trk_lock

   ====================================================  ==================
   Step while locked                                     Fall at update
   ====================================================  ==================
   Errors of ±128, then 1,024                            3
   Errors of ±128, then −1,025                           3
   Errors of 256, then one error of 2,064                1
   Filter at −448, then 1,024                            4
   ====================================================  ==================

The test ``trk_handover`` drives one loop filter with a = 3, m = 6, a
threshold of 1024, a count of 8 and tracking shifts of 6, 8 and 15, with a
per-symbol error and an accumulated error of its own for every update. A
model of sections 7.1, 7.2 and 7.8 in the generator gives the lock bit,
integrator, output and the error taken for every update, and the device
matches it in all 245 updates. The sequence acquires on a per-symbol error
of ±300 with the accumulated error at 200, holds lock while the per-symbol
error swings by ±3000, and steps the accumulated error to twice the
threshold, which clears lock at the 41st update against n(6) = 70. While the
accumulated error stays there, each hand-over goes back to Acquire at the
next update. An accumulated error of 20 times the threshold during the
settling updates aborts them, and a hold clears lock. First lock comes at
update 23, the 16 settling updates after the hand-over at update 7.

The test ``trk_doppler`` drives ``cdm_trk_dop`` with the rotated pilots of
the loop model's channels, quantized to 16 bits at a unit cell of 4096, and
compares every readout with an independent model of section 6.5 that uses
the exact coherence curve instead of the tables. One pass of each channel
is not taken, and one channel is cleared in the middle, so the model must
follow which passes enter a block. One case has real pilots, so both sums
have no imaginary part. Two more cases step the pilot level every 8 passes
towards the mean level of the last 8, by up to 6 dB in steps of 1/16 dB as
the held in-band gain does, and pass R(−n) as ``gain_inverse``. Their
readouts are compared with the floating-point reference of the verification
plan (section 4.7), which takes the steps out with the running product of
the ``gain_inverse`` fields, and the 100 Hz case is cleared in the middle.
Without the gain factors, 7 of their 8 readouts fall outside the limit, by
up to 1,070 LSB. The results are below.

.. table:: Results of trk_doppler

   ==============================  ========  ========  ============  ==========  ==========
   Channel                         Blocks    2^n       Mean reading  Model mean  Worst diff
   ==============================  ========  ========  ============  ==========  ==========
   2K static, 15 dB C/N            3         6         86            84          6
   2K two paths 45 Hz, 30 dB       3         6         771           773         3
   2K two paths 100 Hz, 30 dB      3         6         1,313         1,311       5
   2K two paths 180 Hz, 30 dB      5         5         3,007         3,004       6
   8K two paths 45 Hz, 30 dB       3         4         2,518         2,512       19
   2K real pilots, amplitude       2         4         1,790         1,790       3
   swing of 0.4 over 9 symbols
   2K two paths 45 Hz, 30 dB,      3         6         747           748         3
   level steps
   2K two paths 100 Hz, 30 dB,     5         5         1,737         1,739       6
   level steps, cleared
   ==============================  ========  ========  ============  ==========  ==========

The limit is 1 % of the model reading plus 32 LSB. The short blocks keep the
test fast, so their readings scatter about the true spread far more than the
2^8-pass blocks of section 6.5.

The test ``trk_signal`` feeds the coherence test with the scaled pilot
products of 2K and 8K passes built in numpy from 16-bit pilots, and compares
every decision with a model of the rule. Noise passes carry unit-power noise
alone. Signal passes carry the boosted continual pilots through a static
channel, a sampling offset or two Rayleigh paths 250 samples apart, at the
pilot signal-to-noise ratio given. The Doppler case turns over 0.125 of the
symbol rate, the Doppler bound of the slanted pilot grid. The results are
below.

.. table:: Results of trk_signal

   ==========================================  ======  =============  ===================  =======
   Passes                                      Count   Ratio, mean    Judged wrongly       Limit
   ==========================================  ======  =============  ===================  =======
   2K, noise alone                             1,500   0.23           1 (max ratio 0.50)   0.2 %
   8K, noise alone                             300     0.12           0 (max ratio 0.28)   0.2 %
   2K, static channel, 5 dB                    200     0.82           0                    5 %
   2K, two Rayleigh paths at 0.125, 30 dB      200     0.92           4, once two in a     5 %
                                                                      row
   8K guard 1/4, 100 ppm, 20 dB                100     0.71           0                    5 %
   8K guard 1/4, 100 ppm, 5 dB                 100     0.61           0 (min ratio 0.54)   5 %
   ==========================================  ======  =============  ===================  =======

The test ``trk_fade`` runs the ``trk_loops`` scenario in 2K guard 1/4 over
200 windows without the ramp and with noise alone in windows 50 to 69, and
the model of the generator holds the loops as section 7.5 states. The words
of every window stay within 1 LSB of the model. Both words keep one value
through the fade, both lock bits fall at window 52, and the sampling lock
sets again at window 81 and the carrier lock, with its count of 24, at
window 97, 11 and 27 windows after the signal returns, as in the model. From
window 130 to the end the NCO word lies 11.4 LSB and the sampling word
0.1 LSB from the true offsets on average.

The test ``trk_timing`` closes the timing loop over synthetic profiles. Each
profile is the inverse transform of N points of the pilot grid of a static
channel with complex noise 30 dB below the peak tap, in the rotated frame, so
it does not change when the window moves. The profile of window s is
delivered during window s + 2 with the descriptor of window s, as the FFT
delivers it. The generator models the scan, the filter, the residue and the
moves bit for bit, and the check compares W, the lock bit and the extent of
every window with it and then checks the result against the channel itself:
the middle of the paths within 1.5 samples of Ng/2, the span within 2
samples of the path spread, every path inside the guard, W unchanged over the
last 40 windows and the loop locked. The scenarios and results are below.

.. table:: Results of trk_timing (guard 1/4 unless stated)

   ====================================================  ======  ============  ======  ======
   Channel (delays in the window frame at W = 0)         Mode    Final W       Middle  Span
   ====================================================  ======  ============  ======  ======
   One path at 30                                        2K      226           256.0   1
   Paths at 90 and 551 (40 and 501 with the window 50    2K      −64 then −14  256.0   361
   samples early), second path moved to 450 at window
   200
   0 dB echo at 0.9·Ng, first path at −80                2K      106           256.4   462
   0 dB echo at 0.9·Ng, first path at 80                 2K      −54           256.4   462
   0 dB echo at Ng, first path at 40                     2K      −40           256.0   513
   0 dB echo at 0.9·Ng, first path at 200                8K      −98           1023.6  1845
   Paths at 90 and 340, the later one absent from the    2K      41            256.0   251
   profiles of windows 100 to 113 and the earlier one
   from those of windows 140 to 143
   As above, the later path absent from the profiles     2K      41            256.0   251
   of windows 0 to 13 only
   One path at 30, a 0 dB path at 337.2 (0.6·Ng later)   2K      226 then 72   255.6   309
   switched on at window 100
   The same in guard 1/8 with the new path 0.9·Ng        2K      98 then −17   128.2   232
   later, at 260.4
   One path at 30, a 0 dB path at 490.8 (0.9·Ng later)   2K      226 then −4   256.4   462
   switched on at window 100
   Paths at 30 and 490.8, the later one switched off at  2K      −4 then 226   256.0   1
   window 100
   ====================================================  ======  ============  ======  ======

The test runs with ``TIM_CFG.hold`` at 8 and ``forget`` at 64. In the
two-path case W holds at −64 for the 60 windows before the path moves. The
chosen extent decays to the new last edge, but the window extent keeps the
old one for 64 profiles because the union fits the guard, so W leaves −64 at
window 347 and settles at −14 from window 377. In the fade case W stays at 41
and the lock bit stays set from window 100 to window 161, both checked against the channel as well as
against the model. With the hold off the same profiles move the window by
up to 28 samples and clear the lock at the first fade. In the last case the
first move already places the window at 41 and W never changes after it,
where a first move on the profile of window 6 alone would put the window
125 samples early and take 31 profiles to pull it back. Every window of every
scenario matches the model. In every scenario the first profile with an
extent comes from window 6, the first move is made on the profile of window
20 and acts from window 23, and the timing loop locks at window 41.

In the three switch-on cases the extent leaves the guard with the profile of
window 100, the window jumps from window 103, three windows after the
switch, to a place that holds both paths, and the timing lock stays set
throughout. The path at 0.9·Ng in guard 1/4 lies beyond the centred range
and is read where it is only because the range is anchored on the first
path. The check asks for both paths inside the guard within 16 windows
of the switch. When the echo is switched off, the held last edge decays
after 8 profiles and the window extent keeps it for 64 profiles more. The
window then walks back to the one path at the step limit from window 247 and
reaches 226 at window 367, and the timing lock stays set, because the extent
fits the guard all along. These two scenarios run for 480 windows.

The test ``trk_profile`` drives ``cdm_trk_profile`` alone with synthetic
profiles made as for ``trk_timing`` (level 16, hold 8, step limit 4), one
tap every 2 clocks. A model written from sections 6.3, 6.4 and 6.6, the jump
test of section 7.1 and the guard fit of section 7.2 gives, for every
profile, the range start, the usable flag, the guard fit and, where usable,
the jump and fit flags, the error, the extent and the chosen edges, and the
check compares each with the unit. In the scenarios
marked as following, W moves after each profile as a timing loop without a
filter would, by the whole error on the first move and on a jump and
otherwise by at most 4 samples. The check then holds each scenario against
the channel itself, as listed below.

.. table:: Results of trk_profile

   ===============================================  ========  ========================================================
   Scenario                                         Profiles  Result against the channel
   ===============================================  ========  ========================================================
   2K guard 1/4, one path, a 0 dB path 0.9·Ng       50        Jump on the first profile after the switch, then span
   later switched on after 30 profiles, following             462 around 256 (paths 460.8 apart)
   8K guard 1/4, the same at 1843.2                 50        Jump on the first profile, span 1845 around 1024
   2K guard 1/4, 0 dB path at exactly Ng            50        Jump on the first profile, span 513 around 256
   switched on, following
   8K guard 1/4, 0 dB path at exactly Ng            50        Jump on the first profile, span 2049 around 1024
   2K guard 1/4, two paths 0.8·Ng apart, the first  80        Anchor unchanged in the frame of the taps, W unchanged
   absent for 25 profiles, following                          from the first move, no jump, span 411
   The same with the first path absent for 40       90        W unchanged through the fade (at most 2 samples
   profiles, following                                        allowed), both paths inside the guard span on every
                                                              profile after the return, span 411
   The same with the first path off for good and    80        Anchor moved 1224 thirds later on the 16th profile
   ``forget`` 16                                              without it (paths 409.6 samples apart)
   2K guard 1/4, a path 6 dB down switched on       50        Anchor moved 102 thirds earlier on the second profile
   0.4·(P − Ng)/2 before the main path, following             after the switch, span 35
   2K guard 1/32, one path drifting 1.5 samples     260       Path inside the range on every profile, anchor pushed
   later per profile, W held, ``forget`` 255                  later from profile 249 and forgotten on profile 258
   2K guard 1/4, one path on the wrap point of the  32        No anchor for 20 profiles, anchor set once the path
   centred range, then 45 samples later, W held               moved
   Restart after 24 profiles, 6 profiles not        60        Centred range on the first profile after the restart
   accepted and 6 in a fade hold before it
   2K guard 1/8, 0 dB path 0.9·Ng later             50        Jump on the first profile, span 232 around 128
   8K guard 1/32, 0 dB path 0.9·Ng later            50        Jump on the first profile, span 232 around 128
   2K guard 1/4, paths at 0 and 250 samples, the    34        Anchor set on the first path, span 251 around 256
   first absent for the first 4 profiles after a
   restart, following
   2K guard 1/4, a 0 dB path 0.4·Ng after a         50        Guard fit set on every usable profile
   centred path switched on, following
   2K guard 1/4, the later of two paths 0.9·Ng      50        Guard fit set on every usable profile
   apart switched off, following
   2K guard 1/4, paths at 0 and 250 samples whose   57        Span 250 or 251 and guard fit set on every usable
   peak rises by 9.6, 7.1 and 4.0 dB on single                profile, no jump after the first move
   profiles that also carry an image at ±P/4,
   19.5, 18 and 15.4 dB below their own peak,
   following
   The same paths, joined by a path at 400 samples  36        Jump on the first profile of the rise, span 401 from
   10.5 dB below the peak on a rise of 9.6 dB,                there on
   following
   ===============================================  ========  ========================================================

The guard fit of every usable profile is also held against the stimulus.
The delay of each path in the frame of the profile's window is its delay at
W = 0 plus W, and the fit must be set when every path lies from 0 to Ng and
clear when a path lies more than 4 samples outside that span. Paths between
the two are not judged, because their edge taps depend on the main lobe. Over
all scenarios 761 usable profiles have every path inside and 252 have a path
outside, and the check fails with fewer than 100 and 6.

Every profile of every scenario matches the model.

The top-level tests run all three loops with the reset gains on the FFT's
profiles. Their channels have no carrier or sampling offset, so the carrier
and sampling loops lock within a few symbols of the integer word on errors
of a few LSB. In ``top_2k_qpsk`` the first profile puts the path 55 samples
into the window, the acquisition's early placement. The extent drives the
estimator's coefficient set and centre.

In ``top_2k_drift`` (2K QPSK 1/2, guard 1/4, no noise) the offset starts
at 0.1 spacings and ramps by 0.0025 spacings per symbol from reset. The
state reaches LOOP at symbol 18.3 and LOCKED at symbol 61.0, and lock holds
over the 60 symbols of the test while the offset moves by 0.15 spacings. The
carrier residual against the applied NCO word stays within 0.0030 spacings
while locked and ends at −0.0013, against the invariant threshold of
0.025. The word changes once per symbol while the offset moves on, so the
residual sampled every clock sweeps ±0.0013 spacings around its symbol
mean. All 67 packets are correct.

In ``top_2k_fade`` (2K 64-QAM 2/3 at 35 dB C/N, noise alone for the 34
symbols from symbol 70) the hold starts at the second pass without signal,
and ``o_lock`` falls at symbol 72.1. The words and the window keep their
values through the fade, and ``o_lock`` returns at symbol 131, 27 symbols
after the signal, with no restart. The carrier lock, which needs 24 updates,
sets last. The first lock comes at symbol 59.0, and of the 232 packets 229
are correct and 3 are flagged, and none is wrong. Without the fade hold the
loops ran on the noise, the sampling word walked beyond −1,300 ppm and the NCO word by up
to 0.56 spacings (seen with a probe of the loop updates in the same test),
and the block never locked again.

In ``top_2k_rayleigh_100`` (two 0 dB Rayleigh paths at 0 and 250 samples,
100 Hz Doppler each, 2K 16-QAM 1/2 at 30 dB C/N) ``o_lock`` rises at symbol
61.3 and falls at symbol 66.1, and the test fails. The carrier word was
0.035 spacings from the nominal frequency while locked, on a stretch where
the channel's own phase wandered (section 7.6): the acquisition gains had
followed the wander, lock set when the error was small, and the tracking
set, which does not follow the channel back, left an error that the locked
filter passed within five updates. Lock returns at symbol 97.1, and all 122
packets are correct. The earlier carrier loop, with tracking shifts of 3, 4
and 7, a threshold of 512 and a filter of 1/4, locked this run at symbol
70.0 and its carrier detector fell near symbol 114.

These figures are at the reset settings. A copy of the test that programs
the moderate class of the interface specification (section 8.7), which the
readout of this channel selects, was run with ``make test``. There ``o_lock``
rose at symbol 61.3 and held for 300.1 symbols to the end of the run, all
604 packets were correct, and the carrier residual against the applied word
stayed within 0.0028 spacings, against the invariant threshold of 0.0375.
The hand-over of section 7.8 without the clearing of the ramp accumulator
had walked the word to 0.089 spacings in the same run, and lock fell at
symbol 99.1. On the tree merged with the read-range anchor the same copy
lost ``o_lock`` 8.0 symbols after it rose at symbol 102.8. The three loops
set lock at symbol 61.3 as before and stayed locked, and the state fell to
SYNC on a loss of outer sync (known issues, section 1.2). A probe of the
anchor showed it set on the first profile after the integer word, which held
only the second path, so the first path read 433 samples after it. With the
anchor decided at the end of the gathering (section 6.6), the test as it
stands, with the firmware starting in the moderate class, holds ``o_lock``
for 300.1 symbols from symbol 61.3. It still fails on 178 flagged packets of
604, with the same figures when a copy keeps the range centred.

A probe of the profile updates in an earlier run of this test read the
first move on the profile of window seq 26, from the edges of eight
profiles, with a span of 251 samples. With the extent of each profile
alone, the first move centred the one path that was seen, the window took
31 profiles to come back at the step limit, and each later fade of a path
moved the middle by 125 samples and cleared the timing lock, so ``o_lock``
never rose within 150 symbols.

In ``top_2k_sfn_on`` (2K 64-QAM 2/3 at 30 dB C/N, a 0 dB echo at 461
samples switched on at symbol 69.0 while locked, run with ``make test`` and
the test named in ``TESTS``) the anchored range reads the new path as a
post-echo and the window jumps to hold both paths. ``o_lock`` falls 5.6
symbols after the switch with the three loop locks set, returns 10.6 symbols
after it, and every packet is correct or flagged. The test fails on the
packets of the locked period that follows (97 where 106 are expected), for
the reason given in the known issues (section 1.1). Before the anchor the
same switch-on read as a path before the window's path and lock did not
return within 40 symbols.

In ``top_2k_phase_noise`` (2K 16-QAM 1/2 at 30 dB C/N, a Wiener phase of
20 Hz linewidth, 11° RMS per symbol) lock does not set within the 150
symbols of the test, and all 214 packets are correct. The phase at this
linewidth stays outside the targets, which ask for lock under 2 Hz.
