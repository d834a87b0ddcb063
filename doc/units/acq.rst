==========================================
Acquisition (cdm_acq)
==========================================

1. Design
=========

``cdm_acq`` finds mode, guard, coarse timing and the fractional carrier
offset from the cyclic prefix of the baseband stream, and later the integer
carrier offset from two consecutive pilot pre-passes of the FFT. It follows
the two-phase strategy of the reference chapter (OFDM for Digital
Broadcasting Applications, section 3.3.1): acquisition runs once, then hands
timing and offset to tracking.

The cyclic-prefix correlator evaluates eight hypotheses, one for each pair
of mode and guard, numbered h = 4·mode + guard with the ``mode_e`` and
``guard_e`` codes. Its datapath is split into sub-modules:

.. table:: Sub-modules

   ==================  ===============================================================
   Module              Function
   ==================  ===============================================================
   ``cdm_acq_corr``    Sample reduction, delay line, lag products, window sums
   ``cdm_acq_log2``    Base-2 logarithm of the window magnitude and energy
   ``cdm_acq_hyp``     Per-hypothesis peaks and leading edges, decision, offset average
   ``cdm_acq_int``     Integer offset search on the widened pilot pre-pass
   ``cdm_acq_pkg``     Sizes, hypothesis geometry and the register logarithm
   ``cdm_cordic``      Shared vectoring CORDIC, see the CORDIC datasheet
   ==================  ===============================================================

Every baseband sample is processed in a slot of 16 clocks, and the eight
hypotheses share one vectoring CORDIC and one metric pipeline, one
hypothesis per clock.

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ===============  ===  ====================  ===============================================================
   Port             Dir  Type                  Function and timing
   ===============  ===  ====================  ===============================================================
   i_bb_valid       in   logic                 Baseband strobe, at least 17 clocks apart (32 at the boundary)
   i_bb_data        in   ``cplx_t``            Baseband sample
   i_start          in   logic                 Starts the correlator, a pulse or a level
   i_mode           in   ``mode_e``            Programmed mode, used when ``i_auto_mode`` is low
   i_guard          in   ``guard_e``           Programmed guard, used when ``i_auto_mode`` is low
   i_auto_mode      in   logic                 1 takes mode and guard from the correlator
   i_acq_edge_frac  in   [7:0]                 Leading-edge level f, 1/256 of the peak
   i_acq_confirm    in   [3:0]                 Consistent periods needed, 0 to 15
   i_acq_margin     in   [7:0]                 Winner over runner-up, 1/16 per LSB
   i_acq_avg_log2   in   [3:0]                 Offset average over 2^n periods, 0 to 15
   i_int_ratio      in   [7:0]                 Integer search, best over second, 1/16 per LSB
   i_int_start      in   logic                 A rising edge starts the integer search
   i_read_log2      in   [3:0]                 Centroid gathered over 2^n symbols, 0 off, 1 to 8
   i_win_shift      in   [12:0]                Window shift W of tracking, modulo Nu
   i_bin_valid      in   logic                 FFT bin strobe, at least 2 clocks apart
   i_bin            in   ``bin_beat_t``        FFT bin, only ``PASS_PILOT`` beats are read
   i_bin_desc       in   ``desc_t``            Descriptor of the bin, ``mode``, ``seq`` and ``seq_break`` read
   o_timing_valid   out  logic                 One-clock pulse, once after each flush
   o_timing_count   out  [31:0]                First sample of an FFT window, see section 5
   o_timing_mode    out  ``mode_e``            Detected or programmed mode, valid with the pulse and after
   o_timing_guard   out  ``guard_e``           Detected or programmed guard, valid with the pulse and after
   o_frac_word      out  signed [23:0]         Fractional offset correction, NCO word units
   o_int_valid      out  logic                 One-clock pulse when the integer search passes
   o_int_word       out  signed [23:0]         Integer offset correction, NCO word units
   o_status         out  ``acq_status_t``      Decision and search status, see section 8
   o_centroid       out  ``centroid_t``        One-clock centroid report, see section 5.1
   ===============  ===  ====================  ===============================================================

The baseband sample count starts at 0 with the first ``i_bb_valid`` after
reset or flush and counts every strobe, also before ``i_start``. The
correlator reads samples only from the strobe after ``i_start`` on. The
register ports are read while the unit runs, so they must be stable from
``i_start`` to the end of the search.

3. Correlator
=============

3.1 Samples and window sums
---------------------------

Each component is reduced to 8 bits as round(x/2^IN_SHIFT), saturated to
±127, with the parameter ``IN_SHIFT`` (default 6). The metric is normalized,
so the reduction only has to keep the signal well inside 8 bits. A sample
x(n) is written to an 8192-word delay line, which returns x(n−2048) and
x(n−8192) for the lags L of 2K and 8K. For each lag the unit forms::

   c_L(n) = x(n)·conj(x(n−L)),  e_L(n) = |x(n)|² + |x(n−L)|²

and keeps running sums P_L(n) and E_L(n), wrapping modulo 2^28. A second
delay line per lag holds these sums, 512 deep for 2K and 2048 deep for 8K,
so the window sums of all four guards are::

   Γ(n) = P_L(n) − P_L(n−Ng),  Φ(n) = E_L(n) − E_L(n−Ng)

with Ng = Nu/32, Nu/16, Nu/8 and Nu/4. Delayed samples and sums that were
never written after reset or flush read as zero. The eight hypotheses read
the sum lines in eight clocks of a sample's slot, and each read sum is
registered before its subtraction, so every stage holds one operation.

3.2 Metric
----------

The metric of each hypothesis is the base-2 logarithm of the normalized
correlation::

   M(n) = log2(2·|Γ(n)| / Φ(n)),

in signed 16 bits with 8 fraction bits. It is 0 for an exact repetition and
negative otherwise. The magnitude of Γ comes from the CORDIC after Γ is
scaled by 2^-7. The
logarithm takes the leading one and adds 11/32·f·(1 − f) to the mantissa f,
which is within 0.006 of log2. Zero correlation or zero energy reads as
−64.0. The window of n ends at sample n, so for a single path the metric
peaks on the last useful sample of each symbol.

3.3 Leading edge
----------------

Every hypothesis has a position counter modulo its own period Nu + Ng, and
all eight start at 0 on sample 10,240 after ``i_start`` (8192 + 2048), when
every delay line is full. Per period each hypothesis keeps the peak of M and
the leading edge of the plateau that holds the peak.

The edge threshold is T = R + log2(f/256), where f is ``i_acq_edge_frac``
(0 acts as 1) and R follows the period peaks as R ← (R + peak)/2 in the log
domain, starting from the first peak. An upward crossing is a sample with
M ≥ T while the detector is armed. A crossing disarms the detector, and it
re-arms when M falls below T − 1, half the threshold level. The position and
sample count of the latest crossing are kept across period boundaries, so a
plateau that wraps around the position counter keeps the crossing that began
it, even in the previous period. When a new peak is found at or above T, the
edge of the period is that crossing. A peak below T is its own edge.

A low edge fraction moves the window early, which limits the fraction from
below (section 7).

3.4 Decision
------------

At the end of each period a hypothesis publishes its peak, edge position and
edge sample count. Its confirm count rises by one (saturating at 15) when the
edge lies within Nu/64 of the previous period's edge, measured around the
period, and returns to 0 otherwise. The first period of a hypothesis never
counts as consistent. After every published period the eight results are
scanned.

- With ``i_auto_mode`` high, every hypothesis must have published at least
  once. The candidates are the hypotheses whose confirm count is at least
  ``i_acq_confirm``. The best candidate wins when its peak exceeds that of
  the best other candidate by log2(margin/16) or more, or when it is the only
  candidate. Margins up to 16 accept any lead.
- With ``i_auto_mode`` low, the programmed hypothesis wins when its confirm
  count is at least ``i_acq_confirm``. The other hypotheses still run, for
  the monitor.

Shorter guards than the true one also correlate fully, but their periods do
not match the stream, so their edges drift and never confirm.

4. Fractional offset
====================

After the decision the unit adds the peak correlation Γ of the winner over
the next 2^avg periods (avg = ``i_acq_avg_log2``), each scaled by 2^-avg,
and takes the angle of the sum with the CORDIC. Phasors are added rather
than angles, so an offset of exactly half a spacing gives one consistent
sign. A carrier offset of ε spacings turns Γ by 2πε, so

   o_frac_word = −round(ε·2^16),  −32768 ≤ o_frac_word ≤ 32768,

which cancels the offset when added to the NCO word. An offset of exactly
half a spacing may read with either sign, and two acquisitions of the same
stream can differ by one whole spacing in ``o_frac_word``. The integer search
measures against the word that was applied (section 6), so the sum of both
words is the same either way.

5. Timing report
================

``o_timing_valid`` pulses once, when the average is complete, together with
``o_timing_count``, ``o_timing_mode``, ``o_timing_guard`` and
``o_frac_word``. The count is in baseband samples since the last flush and
names the first sample of an FFT window, one whole symbol period earlier
than the edge or later by a multiple of the period. With the edge crossing
at sample count C,

   o_timing_count = C − (Nu − 1) + ⌊(256 − f)·Ng / 512⌋.

The crossing lies on the rising slope of the metric, before the last useful
sample of the first path. For a single path it is early by (1 − f/256)·Ng,
and the correction moves it back by half of that. The window therefore
starts inside the first path's guard, at most (1 − f/256)·Ng/2 samples
before its end, which keeps it free of intersymbol interference for every
echo shorter than the rest of the guard. A 0 dB echo at exactly Ng leaves
no free position, and the window then starts about (1 − f/256)·Ng/2 samples
early. The count is taken from the period on which the decision was made.

5.1 Centroid
------------

The correlator keeps running after the timing report, and the window sums of
the reported mode and guard are also gathered into a centroid. For each
symbol k the frame origin is the last sample of window k as acquisition
placed it, o_k = ``o_timing_count`` + k·(Nu + Ng) + Nu − 1, and a window sum
ending at sample count x lies at x − o_k. A path whose useful part starts d
samples after that window start peaks at d. The frame of one symbol runs from
Ng/2 − (Nu + Ng)/2 to Ng/2 + (Nu + Ng)/2 − 1 about its origin, which holds
the whole correlation triangle of every path between −P/2 and Ng + P/2. The
origin does not follow the window moves of tracking, so a move during a
gather does not disturb the sums. At the end of the gather the centroid is
taken into the frame of the window by adding W, the ``i_win_shift`` at the
start of the last frame read as a signed value between −Nu/2 and Nu/2. The
result is the frame of the tracking profile (tracking datasheet, section
6.3).

The weight of a window sum is the real part of Γ, scaled by 2^-2 and
saturated to 16 bits. The real part is used rather than the magnitude
because the carrier loop has turned Γ onto the real axis by then, and the
noise and the cross terms between data samples then average to zero in both
sums. The magnitude would add a floor that pulls the centroid to the middle
of the frame. Each path contributes a symmetric triangle of base 2Ng weighted
by its power, so the centroid c = Σ d·Re Γ / Σ Re Γ is the power-weighted mean
delay of the channel. The sums are listed below.

.. table:: Centroid sums

   ======  =====  ==================================================
   Sum     Bits   Content
   ======  =====  ==================================================
   moment  56     Σ (x − o_k)·Re Γ over the frames, signed 16-bit delay
   weight  40     Σ Re Γ over the frames
   ======  =====  ==================================================

Each sum is added in two halves on consecutive clocks. A gather starts at the
first whole frame after the timing report and ends after 2^n frames
(n = ``i_read_log2``). The weight is then shifted down to 16 bits and the
moment with it, the quotient is formed one bit a clock over 13 clocks and
rounded to nearest. With W added, ``o_centroid`` carries it for one clock in
samples, two's complement (14 bits), together with W itself in the same
format, so that tracking can move it into the frame of a later window. No
report is made when the weight is not positive or the centroid lies outside
±8191 samples. The next gather starts
with the next frame, so reports come every 2^n symbols. With
``i_read_log2`` at 0 nothing is gathered. A flush or a new timing report
restarts the gather.

6. Integer search
=================

A rising edge of ``i_int_start`` starts a search. The first complete
pre-pass (``pass`` = ``PASS_PILOT``, from ``first`` to ``last``) that begins
after the start is skipped, because its window was taken before the
fractional word reached the NCO. The unit stores the next complete pre-pass
in a RAM, one bin per address in arrival order. The following pre-pass is
correlated with it when its ``seq`` is one more and its ``seq_break`` is low.
Otherwise it replaces the stored pass and the unit waits for the next one.

Both passes of a search therefore carry the same fractional correction, and
m is the integer offset left after that correction. With a carrier offset of
exactly +0.5 spacing, for example, ``o_frac_word`` of −32768 gives m = 0 and
``o_frac_word`` of +32768 gives m = +1. A pass taken with the offset still
at half a spacing spreads every pilot over two neighbouring bins at about
0.64 of its amplitude. Paired with a corrected pass it then leaves too little
lead over the data carriers seen by the other hypotheses, and the ratio test
fails. The control unit must raise ``i_int_start`` before the first window
after ``o_timing_valid`` begins, which it does within two clocks of the
report.

The pass must be widened, 17 bins per continual pilot for m = −8 to +8 in
that order, as the FFT emits it during the search. The unit takes m from the
arrival order and p as ``carrier`` − m. For each bin it forms
Y_s(p+m)·conj(Y_{s−1}(p+m)), scaled by 2^-12, and adds it to a coherent sum
for m. The pilots are grouped by p into sub-bands of 1024 carriers in 2K (2
sub-bands) and 512 carriers in 8K (14 sub-bands). When p enters a new
sub-band the magnitude of each coherent sum is added to the total of its m
and the sum restarts. The magnitudes tolerate a phase ramp across the band,
as a sampling offset causes. At 100 ppm the pilots at the two ends of a
sub-band turn against each other between symbols by 0.8 rad in 2K and 0.4 rad
in 8K, which costs about 3% and 1% of the coherent sum.

The m with the largest total wins when 16·total(m) > ratio·second, with
ratio = ``i_int_ratio``. The sub-band width sets the margin of this test
(section 6.1). The unit then pulses ``o_int_valid`` with
``o_int_word`` = −m·2^16 and sets ``int_offset`` = m and ``int_done``. When
the test fails it sets ``int_done`` and ``int_fail`` and gives no pulse. A
carrier offset of +m spacings moves carrier k to bin k + m and reads as
``int_offset`` = +m. The result comes about 80 clocks after the last bin of
the second pass. ``int_done`` and ``int_fail`` clear at the next start.

6.1 Margin behind a strong echo
-------------------------------

Every m other than the true offset sums products of data cells, which add
with random phases, while the true m sums the continual pilots coherently
within each sub-band. The lead of the winner over the largest of the other
16 totals therefore grows with the number of pilots in a sub-band. With the
earlier sub-bands of 128 carriers in 2K, which held about three continual
pilots each, the winner's total was only about 2.5 times the mean of the
others on a flat channel, and the largest of them lay near half the winner,
so the reset ratio of 2 had almost no margin.

A 0 dB echo turns that margin negative at some delays. The continual pilots
sample \|H\|² = 2 + 2·cos(2π·k·τ/Nu) at fixed carriers, while the data cells
see its mean of 2. At τ = 460 samples in 2K guard 1/4 the team's pilots see
a mean \|H\|² of 1.72, and the winner fell below the ratio test in every
search. Each failure restarted acquisition, so the block never locked. At
461 samples the pilots see 2.09, and the search passed. A top-level run at
460 samples read the winner at 1.69 to 1.82 times the runner-up over four
searches. A floating-point model of the search over random data, written
from this section, also fails at 410 samples (0.8·Ng) and passes at 461 for
most draws.

The 2K sub-bands are therefore 1024 carriers wide, with about 22 continual
pilots each. Over 60 draws at each point the model then gives a median ratio
of 3.4 at 460 samples and 4.7 on a flat channel, and every draw passes at
0.5, 0.6, 0.7, 0.8, 0.9 and 0.95 of Ng and at 460 samples, with and without
a sampling offset of 100 ppm. Sub-bands of 512 carriers in 2K still failed 2
of 60 draws at 460 samples. The 8K sub-bands hold about 13 pilots each and
keep a wide margin.

7. Registers
============

The unit reads the register fields in the port table. Their reset values
come from the control unit. For the measured results below the tests used
edge fraction 205, confirm 2, margin 24 and integer ratio 32.

The edge fraction ``ACQ_CFG.acq_edge_frac`` must be at least 171 (``0xAB``).
With a 0 dB echo at exactly Ng the window starts about (1 − f/256)·Ng/2
samples before the end of the first path's guard (section 5). Tracking
reads the channel profile over Ng/2 ± Nu/6 of the window frame, and the
pilot-grid profile repeats every Nu/3 samples. At guard 1/4 the echo then
lies at (1 − f/256)·Ng/2 + Ng, which stays inside that range only for
f ≥ 171. A lower fraction lets the echo alias before the first path, and
the timing loop settles on the wrong side of the guard. The control unit
rejects lower values in its register checks.

8. Status
=========

``o_status`` holds the fields below.

.. table:: Status fields

   ============  ===============================================================
   Field         Meaning
   ============  ===============================================================
   found         Set with ``o_timing_valid``, cleared by reset and flush
   mode, guard   Copies of ``o_timing_mode`` and ``o_timing_guard``
   int_done      The integer search has finished since its last start
   int_offset    Winning m of the last search, spacings
   int_fail      The last search failed the ratio test
   mode_change   After the report, the automatic rule chose another hypothesis
   ============  ===============================================================

``mode_change`` is sticky until reset or flush. The control unit flushes and
restarts acquisition on it.

9. Reset, flush and errors
==========================

``i_rst_n`` low and ``i_flush`` high have the same effect. They stop the
correlator until the next ``i_start``, clear every hypothesis, the decision,
the status and the integer search, and restart the baseband count. RAM
contents are left alone and are never read before they are written again.

Assertions report baseband strobes closer than 17 clocks, bins on
consecutive clocks, a pre-pass longer than 4096 bins and a timing pulse
longer than one clock. A stream that never confirms a hypothesis gives no
report, and the control unit times the search out. A pre-pass that is not
widened gives a meaningless integer result.

10. Memories
============

The memories are listed below.

.. table:: Memories

   ====================  ===========  ================  ======================================
   Memory                Size         Wrapper           Use
   ====================  ===========  ================  ======================================
   Sample delay line     8192 x 16    ``cdm_ram_1r1w``  Reduced samples, lags 2048 and 8192
   2K sum line           512 x 84     ``cdm_ram_1r1w``  Running sums of lag 2048
   8K sum line           2048 x 84    ``cdm_ram_1r1w``  Running sums of lag 8192
   Pre-pass store        4096 x 32    ``cdm_ram_1r1w``  Previous widened pre-pass
   ====================  ===========  ================  ======================================

11. Measured results
====================

The test ``acq_timing`` feeds 2K streams from its own OFDM generator (QPSK on
K carriers with the team's continual pilots, carrier k on FFT bin
k − (K−1)/2, guard, echo, AWGN at 25 dB and a carrier offset) directly as
baseband, one sample per 32 clocks. ``acq_mode`` adds 8K streams at 20 dB and
a 2K stream whose guard changes after the report. Timing errors are taken
from the first useful sample of the direct path, modulo the period, with a
limit of ±Nu/24. The results are below.

.. table:: Results of acq_timing and acq_mode

   ================================================  ==========  ===========  ============  ============
   Case                                              Decision    Timing       Offset error  Samples to
                                                                 error        (spacings)    report
   ================================================  ==========  ===========  ============  ============
   2K 1/32, auto, offset 0.21                        2K 1/32     −7           0.0006        27,137
   2K 1/16, auto                                     2K 1/16     −14          0.0004        27,649
   2K 1/8, auto                                      2K 1/8      −24          −0.0002       28,673
   2K 1/4, auto                                      2K 1/4      −47          −0.0003       30,721
   2K 1/4, 0 dB echo at Ng, auto                     2K 1/4      −49          0.0093        30,721
   2K 1/4, 0 dB echo at 461, wrap 200 into plateau   programmed  −16          −0.0011       30,721
   Same, 8 other start phases, worst                 programmed  −37, +16     0.0122        38,401
   2K 1/8, offset exactly +0.5                       programmed  −23          −0.0002       37,889
   2K 1/16, offset exactly −0.5                      programmed  −8           −0.0009       36,353
   8K 1/4, auto, offset −0.27                        8K 1/4      −191         0.0005        61,441
   8K 1/32, auto, offset 0.4                         8K 1/32     −22          −0.0004       52,481
   8K 1/8, 0 dB echo at Ng                           programmed  −16          0.0056        56,321
   2K 1/4 then 1/16, auto                            2K 1/4      −46          0.0003        23,041
   ================================================  ==========  ===========  ============  ============

The limit on the offset error is 0.03 spacing, and the limit on timing is 85
samples in 2K and 341 in 8K. In the last case ``mode_change`` rises after
the guard changes and stays low in every other case. The start-phase sweep
puts the wrap of the position counter at every part of the plateau. The
sample counts include the fill of 10,240 samples and the offset average of
4 periods (2K) or 1 period (8K).

The test ``acq_int`` drives numpy FFT bins of three consecutive symbols as
widened pre-passes. Each case starts the search inside a pass. The first
whole pass after the start comes from a window taken before the fractional
word was applied, and the second follows it in sequence. A sequence gap and
the pair of corrected passes come next. The results are below.

.. table:: Results of acq_int

   ========================================================  ============  ==========
   Case                                                      Expected      Reported
   ========================================================  ============  ==========
   2K 1/4, offsets −8, −3, 0, +5, +8 (+0.02), echo, 20 dB    m             m, pass
   2K 1/4, +3.5, estimate +0.5 and −0.5, 25 dB               +3, +4        +3, +4, pass
   2K 1/4, −0.5, estimate +0.5 and −0.5, 25 dB               −1, 0         −1, 0, pass
   8K 1/4, −3, phase ramp of ±2.7 rad across the band        −3            −3, pass
   8K 1/32, +6.01, phase ramp of ∓2.7 rad                    +6            +6, pass
   2K, noise only                                            fail          fail
   2K, only the top sub-band correlates, first pass noise    +3            +3, pass
   ========================================================  ============  ==========

In the half-spacing cases the first pass still carries the half spacing.
Without the skip of section 6 the search paired it with the first corrected
pass, and the +3.5 case with the estimate +0.5 and the top sub-band case
failed the ratio test.

All three tests pass in the simulator, each in under 40 seconds.

At the top level the echo acquisition tests run 2K 64-QAM 2/3 at guard 1/4
and 30 dB C/N through a 0 dB static echo. Copies of two of them were run with
``make test`` and the test named in ``TESTS`` after the sub-bands were
widened, with the results below. The other points of the sweep (0.5, 0.6,
0.7, 0.9 and 0.95 of Ng in 2K and all of 8K) were not run with this change.

.. table:: Acquisition through a 0 dB echo, 2K guard 1/4

   =============  ================  ==========  ===========  ================
   Echo delay     First correct     First lock  Lock held    Packets
                  packet (symbol)   (symbol)    (symbols)
   =============  ================  ==========  ===========  ================
   460 samples    46.3              75.1        30.2         219, all correct
   410 (0.8·Ng)   29.2              59.1        30.1         223, all correct
   =============  ================  ==========  ===========  ================

Lock was held to the end of both runs. The limit on the first correct packet
is 140 symbols. Before the change a run at 460 samples never locked, and
acquisition restarted six times in 150 symbols.
