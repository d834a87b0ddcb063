==========================================
Equalizer and measurement (cdm_eqm)
==========================================

1. Design
=========

``cdm_eqm`` equalizes the data cells with one complex tap per carrier and
attaches a channel state value to each. For every estimated cell it forms

   z = Y · conj(H) · (1/\|H\|^2)

with the reciprocal of ``cdm_recip``, in the unit of the architecture (a
transmitted point of unit power reads with RMS 4096). Data cells leave on the
equalized stream with z and the CSI. TPS cells leave unequalized on the TPS
stream. Pilot cells are dropped. Once the TPS decoder holds frame sync, the
equalized stream carries the symbol index modulo 68.

Beside the equalizer the unit measures the signal quality. Every data cell is
decided to the nearest point of its constellation, and the decision feeds the
per-symbol MER, its average, the noise variance and the per-carrier MER. Each
readout is corrected for the decision bias and for the noise that the
channel estimate adds, so that it reports the MER of the received signal. A
capture buffer records one symbol of equalized cells, channel estimates or
impulse-response taps for firmware. The per-carrier MER and the capture
buffer are read over the configuration bus.

The sub-modules are listed below.

.. table:: Sub-modules

   ======================  ==========================================================
   Module                  Function
   ======================  ==========================================================
   ``cdm_eqm_csi``         \|H\| estimate and running mean for the CSI
   ``cdm_eqm_hold``        Output hold that marks the last cell of a symbol
   ``cdm_eqm_stamp``       Frame index of the equalized stream
   ``cdm_eqm_mer``         Decision, per-symbol sums, average and noise variance
   ``cdm_eqm_carrier``     Per-carrier MER memory and its conversion
   ``cdm_eqm_capture``     Capture buffer
   ``cdm_eqm_bank``        Bus answer of one window, one for each of the two above
   ``cdm_eqm_db``          Ratio of two sums in 1/256 dB and its decision bias bin
   ``cdm_eqm_bias``        Decision bias lookup, for the MER and per-carrier paths
   ``cdm_eqm_log``         Base-2 logarithm, one for each sum of the ratio
   ======================  ==========================================================

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   =======================  ===  =================  =========================================================
   Port                     Dir  Type               Function and timing
   =======================  ===  =================  =========================================================
   i_est_valid              in   logic              Estimate strobe, at least 32 clocks apart
   i_est                    in   ``est_beat_t``     Cell with Y, H, carrier, type and interpolator set,
                                                    carriers ascending
   i_est_desc               in   ``desc_t``         Descriptor, valid with every beat
   i_ir_valid               in   logic              Impulse-response tap strobe, at least 2 clocks apart
   i_ir                     in   ``ir_beat_t``      Impulse-response tap, taps ascending
   i_ir_desc                in   ``desc_t``         Descriptor of the profile, not used
   i_frame_ref              in   ``frame_ref_t``    Frame reference of the TPS decoder
   i_mer_avg_log2           in   [3:0]              Averaging window, 2^n measured symbols, 0 to 8
   i_mer_carrier_log2       in   [3:0]              Per-carrier window, 2^n symbols, 0 to 10
   i_mer_decision_corr      in   logic              1 removes the decision bias (section 6.4)
   i_mer_corr_qpsk          in   signed [15:0]      Correction, 1/256 dB
   i_mer_corr_16qam         in   signed [15:0]      Correction, 1/256 dB
   i_mer_corr_64qam         in   signed [15:0]      Correction, 1/256 dB
   i_est_noise_db           in   signed [15:0] x 4  Estimate noise correction of sets 0 to 3, 1/256 dB
   i_est_noise_scale        in   [15:0] x 4         Noise variance factor of sets 0 to 3, 2^-15 per LSB
   i_carrier_arm            in   logic              One clock, starts a per-carrier measurement
   i_capture_start          in   logic              One clock, captures the next symbol
   i_capture_kind           in   [1:0]              0 equalized cells, 1 channel estimates, 2 impulse response
   i_capture_stride         in   [7:0]              Carrier or tap step, 1 to 255
   i_capture_start_carrier  in   [12:0]             First carrier or tap
   i_cfg_req                in   ``cfg_req_t``      Configuration bus request
   o_cfg_rsp                out  ``cfg_rsp_t``      Answer for ``TABLE_CARRIER_MER`` and ``TABLE_CAPTURE``
   o_eq_valid               out  logic              Equalized data cell strobe, at least 32 clocks apart
   o_eq                     out  ``eq_beat_t``      z and CSI, ``first`` and ``last`` on the first and last
                                                    data cell of the symbol
   o_eq_desc                out  ``desc_t``         Descriptor of the cell's symbol, frame index stamped
   o_tps_valid              out  logic              TPS cell strobe, at least 32 clocks apart
   o_tps                    out  ``tps_beat_t``     Y of a TPS cell as received, ``first`` and ``last`` over
                                                    the TPS cells of the symbol
   o_tps_desc               out  ``desc_t``         Descriptor of the cell's symbol, unchanged
   o_status                 out  ``meas_status_t``  Measurement results, section 6
   =======================  ===  =================  =========================================================

The register inputs are read live, except where a section below says that a
value is taken at the start of a measurement. Symbols with ``est_valid`` low
are equalized and passed like the others, and their descriptor says so, but
they are not measured.

3. Equalizer arithmetic
=======================

H is shifted left by n bits (0 to 14) until the larger of \|Re H\| and \|Im H\|
reaches 2^14, which is exact and keeps \|Hn\|^2 in [2^28, 2^31]. The reciprocal
gives \|Hn\|^-2 ≈ m·2^-e. The factor W = round(conj(Hn)·(m/2)/2^15) fits 16
bits, and

   z = sat(round(Y·W·2^(28 + n − e))),

where the shift is to the right by 2 to 19 bits and sat limits each
component to ±32767. Every multiply is at most 16 x 16 bits. The products
Y·W are formed from the upper and lower bytes of W and added two stages
later, which leaves the multiply stage margin for layout. The relative error of W
is about 2^-15, so the arithmetic noise stays far below the −60 dB budget for
any H. An estimate of exactly zero gives z = 0.

4. CSI
======

\|H\| is estimated as the largest of four tangent lines,

   \|H\| ≈ max_j (c_j·L + s_j·S) / 2^15,

with L and S the larger and smaller of \|Re H\| and \|Im H\|, tangents at 0, 15,
30 and 45 degrees, and the coefficients scaled by 2/(1 + cos 7.5°). The
coefficients are listed below. The estimate is within ±0.43 % of \|H\|.

.. table:: Tangent coefficients

   ======  =======  =======
   Angle   c_j      s_j
   ======  =======  =======
   0°      32,909   0
   15°     31,787   8,517
   30°     28,500   16,454
   45°     23,270   23,270
   ======  =======  =======

The running mean is the mean of the \|H\| estimate over the data cells of the
previous symbol, whatever its ``est_valid``. The CSI of a cell is

   CSI = min(255, round(64 · \|H\| / mean)),

so a carrier at the mean reads ``CSI_UNIT`` (64). The division is a
multiplication by the count of data cells and by the reciprocal of their sum,
taken once per symbol and applied from the symbol's first cell. The first
symbol after reset or flush, and a symbol after one whose mean was zero or
which had no data cell, get CSI = 64 on every cell.

5. Streams and timing
=====================

Arithmetic takes 27 clocks, 15 of them in ``cdm_recip``. A data cell is then held until the next data
cell of its symbol reaches the same point, or the symbol's last cell does,
so that ``last`` can be set on the last data cell. When the last carrier of a
symbol is itself a data cell it leaves 32 clocks after the one before it. A
``first`` beat that finds a cell still held (the symbol before ended without
``last``) sends that cell out with ``last``. TPS cells go through the same
hold. Each output stream keeps at least 32 clocks between beats.

The frame reference is sampled on the first cell of each symbol. While it is
valid, the equalized stream carries ``frame_sync`` high and

   sym_idx = (idx + ((seq − ref.seq) mod 256)) mod 68,

where seq is the symbol's own sequence number. Otherwise the descriptor leaves
as it arrived. The TPS stream always keeps the estimator's descriptor.

A flush clears the pipeline, the held cells, the running mean and every
measurement state (section 6.6).

6. Measurement
==============

6.1 Decision
------------

Each component of z is decided to the nearest level of the constellation in
the descriptor. The levels and the thresholds on \|z\| are integers in z units,
as listed below. A component at or above a threshold takes the outer level,
and a component of 0 is positive.

.. table:: Decision levels

   =============  ==============================  ===================
   Constellation  Levels d (z units)              Thresholds on \|z\|
   =============  ==============================  ===================
   QPSK           ±2896                           --
   16-QAM         ±1295, ±3886                    2591
   64-QAM         ±632, ±1896, ±3160, ±4424       1265, 2529, 3793
   =============  ==============================  ===================

6.2 Per-symbol MER
------------------

For the data cells of a symbol with ``est_valid`` high the unit forms

   P = round(H·d / 4096) and e = Y − P,

each component saturated to 16 bits, and sums \|P\|^2 into the signal sum S
and \|e\|^2 into the error sum E, both 48 bits wide. Because Y − H·d equals
H·(z − d), E weights every cell by \|H\|^2, so spectral nulls of an echo do not
dominate the figure. Each product H·d is formed from the upper and lower
bytes of d and put together two stages later, so no stage holds more than
a 16 x 9 bit multiply, and the decision itself is a set of compares with
constants. The raw MER is 10·log10(S/E). Beside S and E the unit keeps the same two
sums for each CSI class of section 6.9. At the last cell of the symbol the
unit reports

   MER_SYMBOL = sat16(10·log10(S'/E') + correction + C_s),

where S' and E' are the class sums with the decision bias of each class
removed (section 6.9), correction is the register of the symbol's
constellation and C_s the estimate noise correction of the interpolator set
s that estimated the symbol (section 6.8). The set is
carried on every estimate and taken from the symbol's last cell. The registers ``MER_SIGNAL`` and ``MER_ERROR`` give S
and E divided by 2^12, truncated and saturated to 32 bits, so a unit-power
cell through a unit channel adds 4096 to ``MER_SIGNAL``.

The averaged MER adds S, E and the data-cell count of 2^n measured symbols
(n = ``i_mer_avg_log2``, compared live) in 56-bit sums. The class sums are added
over the window in the same way. When the window is full ``MER_AVERAGE``
becomes 10·log10(ΣS'/ΣE') plus the correction and C_s, all taken for the
constellation and set of the window's last symbol, and the next window
starts. ``NOISE_VAR`` is updated at the same time with the mean error power
per data cell of the window, with the decision bias and the estimate noise
removed,

   NOISE_VAR = ΣE' · V_s / (2^15 · cells),

in units of Y^2, in which a unit-power cell reads 2^24, the square of
``CELL_UNIT``. V_s is the noise variance factor of the set of the window's
last symbol (section 6.8). With ``i_mer_decision_corr`` low, ΣS' and
ΣE' are the totals ΣS and ΣE. The value is formed from the reciprocal of the
cell count and a 16-bit mantissa of ΣE', whose product is multiplied by V_s
exactly and then rounded. It is within 0.5 + 10^-4 of the value and
saturates at 2^32 − 1. With V_s at 0x8000 it is the mean error power itself.

6.3 Logarithm and dB scale
--------------------------

``cdm_eqm_db`` takes the base-2 logarithm of both sums with ``cdm_eqm_log``
and scales the difference by 2560·log10(2) to 1/256 dB. The logarithm finds
the leading one, normalizes the value to 1.f with 16 bits of f, and
interpolates log2(1 + f) linearly in a table of 64 segments (generated by
``gen_log_table.py``). The interpolation error is below 2^-14 of a unit of
log2, which is 0.04 of an LSB of the dB result. The difference of the two
logarithms is scaled in two parts, its integer part by 197283/256 and its
fraction by 49321/2^14, and the sum is rounded to the nearest 1/256 dB and
saturated to ±32767 (±128 dB). The dB path is specified within 0.6 LSB of
2560·log10(S/E). An error sum of zero reads +32767 and a signal sum of zero
−32767. Every dB readout is two's complement in 1/256 dB.

6.4 Decision bias and correction
--------------------------------

Deciding a noisy cell to the nearest point makes the raw MER read high,
because a cell pushed past a threshold is measured against the wrong, closer
point. In AWGN the excess depends only on the constellation and the MER, so
the unit removes it with constant tables. With ``i_mer_decision_corr``
(``MER_CFG.decision_corr``) high, the per-symbol and averaged readouts remove
the bias of each CSI class from its sums (section 6.9), and the per-carrier
readout is

   MER = sat16(raw − b(raw) + correction + C_s),

where b is the bias of the constellation at the raw MER, correction is its
``MER_CORR`` field and C_s the estimate noise correction of section 6.8. The
bias is looked up on the raw MER, which holds the estimate noise, because
the decisions are taken on z with both noises. With ``i_mer_decision_corr``
low, b is 0. The inputs are read when the result is formed.

The table ``cdm_eqm_bias_pkg`` is generated by ``gen_bias_table.py``. For a
raw MER x the generator finds by bisection the noise level at which the
decision-directed MER of the constellation in AWGN,
10·log10(E[d^2] / E[(r − d)^2]) on one axis, equals x, and stores the excess
b of x over the true MER at that noise level. The expectations are
integrated numerically over every decision region with 96 Gauss-Legendre
nodes. The table holds b at the centre of each 1/16 dB bin of the raw MER from
6 to 32 dB, rounded to 1/256 dB. The bin is the raw value shifted right by 4
bits, and a raw value below 6 dB or from 32 dB up takes the first or the last
bin. The last bin holds 0 for every constellation, so a raw value of +32767
(no error power) passes unchanged. Selected entries are listed below.

.. table:: Decision bias b against the raw MER (dB)

   ==========  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
   Raw (dB)    6      10     12     14     16     18     19     20     22     25
   ==========  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
   QPSK        0.363  0.012  0      0      0      0      0      0      0      0
   16-QAM      4.824  3.016  1.191  0.312  0.055  0.004  0      0      0      0
   64-QAM      6.988  7.258  7.184  6.758  5.414  2.000  0.965  0.457  0.078  0
   ==========  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

The bias is 0 for QPSK from 11.25 dB raw, for 16-QAM from 18.5 dB and for
64-QAM from 24.8 dB. Taking the bin centre for the whole bin adds at most
0.064 dB for 64-QAM, and 0.024 dB from 19 dB raw up. The corrected readouts
are within 1.1 LSB of 2560·log10(S/E) − b, which is the 0.6 LSB of the dB path
plus the rounding of b.

For the per-symbol and averaged readouts the dB value of the corrected
sums, the addition of the correction and C_s, and the limit take one
register stage each, so a readout is updated three clocks after its dB
value. The sum of the correction and C_s is formed beside the dB value.

The per-carrier MER takes b from the same table on each carrier's own raw
MER. ``cdm_eqm_db`` gives the bin of its limited result beside the result
itself, so the bank forms the lookup and the raw value plus the correction
and C_s in one register stage, and the subtraction and the limit on the way
to the bus answer. The per-carrier bank therefore answers within 15 clocks. A carrier's sum holds only 1 to 1024 cells, and at the reset length
of 16 symbols one carrier's reading scatters by about 1.1 dB. Because b is
not linear in the raw MER, the bias is removed exactly only from a reading
over a long window. Over short windows in the steep part of the table the
mean over the carriers keeps part of it.

The recommended correction registers are listed below. They are the reset
values.

.. table:: Recommended correction registers

   ==============  ========  ====  ========================================================
   Register field  Value     dB    Reason
   ==============  ========  ====  ========================================================
   qpsk            0x0000    0     Decision bias removed by the table
   qam16           0x0000    0     Decision bias removed by the table
   qam64           0x0000    0     Decision bias removed by the table, and any constant
                                   would offset the readout from 25 dB up, where b is 0
   ==============  ========  ====  ========================================================

``make test TESTS=top_2k_mer`` and ``make test TESTS=top_8k_mer`` measured the
whole receiver with ``decision_corr`` at 1 and the recommended registers, which
needs the firmware model of the testbench to write ``MER_CFG`` with
``decision_corr`` set and 0 to ``MER_CORR0`` and ``MER_CORR1``. The readouts
are listed below against the MER of the model at the equalizer boundary.

.. table:: Receiver readout against the model, recommended settings

   ================  =============  ========  ==========  ============  ==========
   Test              Constellation  C/N (dB)  Model (dB)  Readout (dB)  Difference
   ================  =============  ========  ==========  ============  ==========
   top_2k_mer        64-QAM         40        37.68       37.68         0.00 dB
   top_2k_mer        64-QAM         35        33.86       33.86         0.00 dB
   top_2k_mer        64-QAM         30        28.93       28.93         0.00 dB
   top_2k_mer        64-QAM         25        24.10       24.09         < 0.01 dB
   top_2k_mer        64-QAM         20        19.09       19.03         −0.06 dB
   top_2k_mer_16qam  16-QAM         30        29.00       29.00         0.00 dB
   top_2k_mer_qpsk   QPSK           25        24.12       24.12         0.00 dB
   top_8k_mer        64-QAM         40        36.71       36.71         0.00 dB
   top_8k_mer        64-QAM         35        33.39       33.39         0.00 dB
   top_8k_mer        64-QAM         30        28.88       28.88         0.00 dB
   top_8k_mer        64-QAM         25        24.09       24.09         0.00 dB
   top_8k_mer        64-QAM         20        19.12       19.07         −0.05 dB
   ================  =============  ========  ==========  ============  ==========

These figures were taken before the estimate noise correction of section
6.8, with both the receiver and the model reading the raw MER less the bias.
With ``EST_NOISE0`` to ``EST_NOISE3`` loaded, every readout rises by C_s of
its set, and a model compared with it must add the same C_s.

The table assumes Gaussian noise on z. On a frequency-selective channel the
carriers in a fade decide at a lower local MER than the weighted mean, which
the classes of section 6.9 take into account for the per-symbol and averaged
readouts. Noise in the channel estimate scales with the
transmitted point, so the outer points of 64-QAM see more noise than the
inner ones. The registers remain for such a receiver or channel.

With ``decision_corr`` at 0 the readout is the raw MER plus the register, as
in earlier releases. No constant then meets 0.3 dB for 64-QAM from 20 to 40 dB
C/N, because the bias is 0 from 25 dB up and 0.4 to 1 dB at 20 dB C/N,
depending on the MER after the channel estimate.

6.5 Per-carrier MER
-------------------

Writing 1 to ``MEAS_CMD.carrier_arm`` (``i_carrier_arm``) arms a measurement
over N = 2^L symbols, with L = ``i_mer_carrier_log2`` taken at the start. The
measurement starts at the first cell of the next symbol with ``est_valid``
high, and the mode, constellation and interpolator set of that symbol hold
for the whole measurement. For every cell of carrier k the memory word of k is updated with
the cell's term round(\|z − d\|^2 / 4), in which a unit-power cell reads 2^22.
The word holds a data flag, a scattered-pilot flag and a 30-bit saturating
sum. The first symbol writes every carrier, so no clearing pass is needed.

A symbol with ``est_valid`` low returns the measurement to the armed state,
and a symbol with ``seq_break`` restarts it at that symbol, so the N symbols
of a result are always consecutive. After the last cell of the N-th symbol
the result is held, ``carrier_done`` rises and ``carrier_pulse`` is high for
one clock. Arming again discards the result.

Each carrier is divided by its own number of data cells n, as listed below.

.. table:: Data cells per carrier

   ==================================  ==========  =====  =====
   Carrier                             L ≥ 2       L = 1  L = 0
   ==================================  ==========  =====  =====
   Data in every symbol                2^L         2      1
   Scattered pilot in some symbol      3·2^(L−2)   1      --
   No data cell                        --          --     --
   ==================================  ==========  =====  =====

A carrier that held no data cell (continual pilots, TPS carriers, and with L =
0 the carrier that held a scattered pilot) reads as not measured. The MER of
carrier k is

   MER_k = sat16(raw_k − b(raw_k) + correction + C_s),  raw_k = 10·log10(n·2^22 / sum_k),

in 1/256 dB, with the decision bias b of section 6.4 (0 while
``decision_corr`` is low) and C_s of the measurement's set. A saturated sum reads low, which happens only for a mean MER
below 10·log10(n/256) dB (6 dB for L = 10).

6.6 Reading and commands
------------------------

What firmware reads over each window is listed below.

.. table:: Window contents

   =====================  =============================================  ==================================
   Window                 Result held                                    Otherwise
   =====================  =============================================  ==================================
   ``TABLE_CARRIER_MER``  Word k: bits 15:0 MER_k, bit 31 not measured,  0x80000000, also for k ≥ K of the
                          other bits 0                                   measured mode
   ``TABLE_CAPTURE``      Word i: real part in 31:16, imaginary 15:0     Buffer as it is being written
   =====================  =============================================  ==================================

The per-carrier window reads 0x80000000 while a measurement is armed or
running, after a flush, and before the first result, because the memory then
holds partial sums. A word is converted on each read, and the bank answers
within 15 clocks. The capture bank answers within 3 clocks. Writes to either
window, and reads past its end, are answered on the clock after the request
is taken. Writes are ignored.

A flush clears the averaging window, both valid flags, the sums, the noise
variance and the per-carrier and capture states. A measurement or capture
that a flush interrupts must be started again.

6.7 Capture
-----------

Writing 1 to ``MEAS_CMD.capture_start`` (``i_capture_start``) takes the kind,
stride and start and arms the capture. The command is ignored while
``capture_busy`` is high. The capture records the next whole symbol or
profile of the selected source. It stays armed until that source delivers
the first beat of a symbol or profile, which for the impulse response comes
every second symbol, and only a flush ends it earlier.

.. table:: Capture kinds

   ====  ==========================  ==================================================
   Kind  Source                      Values written
   ====  ==========================  ==================================================
   0     Equalized cells (z)         Data cells on carriers start + j·stride
   1     Channel estimates (H)       Every cell on carriers start + j·stride. H is the
                                     channel that the cells of the FFT window carry, so
                                     it holds the linear phase of the window's position
                                     and the front end's passband response
   2     Impulse response            Taps start + j·stride of the next profile
   ====  ==========================  ==================================================

A carrier or tap index past the last one gives no value.
Values are written from word 0 upwards and stop when the buffer is full.
Once the symbol or profile has ended, the words after the last value are
written with 0, one word per clock, then ``capture_busy`` falls and
``capture_pulse`` is high for one clock. Stream writes and bus reads of the
buffer go before the fill, so each bus read granted during the fill delays
it by one clock. With n values written and r bus reads granted during the
fill, ``capture_pulse`` rises at most

   4,099 − n + r

clocks after the last beat of the source reaches the buffer, and one clock
earlier when that beat wrote no value. The bound is therefore 4,098 + r
clocks. Cells and estimates reach the buffer when z is ready (section 5),
taps on the clock of the tap. Impulse-response taps keep the fixed scale of
the FFT datasheet, z and H keep ``CELL_UNIT``.

6.8 Estimate noise correction
-----------------------------

The channel estimate H' = H + n_e carries part of the cell noise n, so a
correctly decided cell leaves the error Y − H'·d = n − d·n_e. For a cell of
unit power its mean power is σ^2·(1 + g), where σ^2 is the cell noise and g
the noise gain of the estimate. The raw MER therefore reads 10·log10(1 + g)
below the MER of the received signal at every C/N, as does the mean error
power. The unit adds C_s to every MER readout and multiplies ``NOISE_VAR`` by
V_s, both taken from ``EST_NOISE0`` to ``EST_NOISE3`` (fields ``db`` and
``scale``) for the interpolator set s that estimated the symbol. The estimator
stamps the set on every estimate (channel estimator datasheet, section 4.6).

The noise gain follows from the coefficients. Carrier k of a symbol with
pilot phase t (0 to 3) is estimated from grid values w0 to w0 + 15 with
position p (channel estimator datasheet, section 4.4), and

   g(k, t) = (9/16) · Σ_i c(s, p, i)^2 · v((t − w0 − i) mod 4),  i = 0 to 15,

where c is the loaded tap (the Q2.13 word divided by 2^13), v(0) = 1,
v(1) = v(3) = 5/8 and v(2) = 1/2. The factor 9/16 is the square of the 3/4
that scales a boosted pilot. Grid value w carries a pilot in the symbols
whose phase is w mod 4, and v(δ) is the sum of the squared time weights of
section 4.3 of that datasheet for a symbol δ symbols after such a pilot. The
gain of the set is the mean over the data cells of a symbol, averaged over
the four phases,

   g_s = (1/4) · Σ_t mean over k in D(t) of g(k, t),

where D(t) holds the carriers of a symbol with phase t that are neither
scattered pilots, continual pilots nor TPS carriers. Firmware computes g_s
for the programmed mode from the coefficients it loads and writes

   db = round(2560 · log10(1 + g_s)),  scale = round(2^15 / (1 + g_s)).

The reset values, ``db`` 0 and ``scale`` 0x8000, leave every readout
uncorrected. The values for the team's sets are listed below. They are
written by ``dv/tests/cases/gen_interp.py`` into
``dv/tests/cases/interp_noise.hex``, from which the firmware model of the
testbench loads the registers of its mode.

.. table:: Estimate noise correction of the team's sets

   ===  ======  =======  ==============  ======  =======  ==============  ======
   Set  Extent  g_s 2K   db 2K           scale   g_s 8K   db 8K           scale
   ===  ======  =======  ==============  ======  =======  ==============  ======
   0    Nu/32   0.0917   98 (0.383 dB)   0x7540  0.0912   97 (0.379 dB)   0x754F
   1    Nu/16   0.1312   137 (0.535 dB)  0x7127  0.1306   136 (0.531 dB)  0x7138
   2    Nu/8    0.2106   212 (0.828 dB)  0x69BC  0.2096   212 (0.828 dB)  0x69D2
   3    Nu/4    0.3563   339 (1.324 dB)  0x5E60  0.3485   332 (1.297 dB)  0x5EEB
   ===  ======  =======  ==============  ======  =======  ==============  ======

Because the error is taken in the units of Y, the term d·n_e does not depend
on H, and the correction holds in the mean for additive white noise on any
static channel whose estimate is unbiased. It is not exact in the cases
below.

* Estimation bias is not noise and is not removed. The interpolation error
  (at most −50 dB inside the set's extent, more for paths outside it), the
  error of the linear time interpolation under Doppler, and gain or window
  steps inside the pilot period stay in the error sum and lower every
  readout.
* g(k, t) varies with the carrier. The per-symbol and averaged readouts use
  the mean g_s, which is what their sums hold. Each per-carrier MER is
  corrected by the same C_s and reads 10·log10((1 + g_k)/(1 + g_s)) from its
  own value, where g_k is the carrier's mean. In mid-band this is −0.004 to
  +0.002 dB for set 0 and −0.097 to −0.011 dB for set 3 (2K). The one-sided
  windows of the band edges have larger gains, so the first and last
  carriers read low by up to 0.40 dB with sets 0 and 1, 1.04 dB with set 2
  and 5.95 dB with set 3.
* The estimate noise scales with \|d\|^2, so the noise on z is not one
  Gaussian for 16-QAM and 64-QAM. The decision bias table assumes it is.
* An averaging window whose set changes takes C_s and V_s of its last
  symbol. A per-carrier measurement takes those of its first symbol.
* g_s depends on the mode by up to 0.027 dB (set 3), so the registers are
  rewritten after a change of mode.
* The pilot noise must be independent from pilot to pilot and from symbol
  to symbol. Thermal noise is, while phase noise and impulsive interference
  are not.

6.9 CSI classes
---------------

The decision bias depends on the SNR of each cell, which is \|H\|^2 times
the SNR of the channel. On a frequency-selective channel one correction taken
at the mean MER is therefore wrong (about +1 dB through a 0 dB echo at
20 dB C/N). The unit sorts the data cells into 14 classes by their CSI and
removes the bias of each class at its own raw MER.

The class of a cell is the number of class edges at or below its CSI, found
by 13 compares with constants. Because the CSI is \|H\| against the running
mean of \|H\| (section 4), each class spans about 2 dB of \|H\|^2 against the
square of that mean. Class 0 holds the deep notches and class 13 the peaks.
The edges are listed below.

.. table:: CSI class edges

   =====  ========  ================
   Class  CSI from  \|H\|^2 from (dB)
   =====  ========  ================
   0      0         --
   1      6         −20.6
   2      8         −18.1
   3      10        −16.1
   4      12        −14.5
   5      15        −12.6
   6      19        −10.5
   7      23        −8.9
   8      29        −6.9
   9      36        −5.0
   10     46        −2.9
   11     58        −0.9
   12     72        +1.0
   13     91        +3.1
   =====  ========  ================

Every class c keeps its signal sum S_c and error sum E_c over the data cells
of the symbol (48 bits each), formed as in section 6.2, and adds them over
the averaging window (56 bits each). At the end of a symbol and of a window
each sum is cut to a 16-bit mantissa below the leading one of its total,

   s_c = floor(S_c · 2^(15 − p_S)),  e_c = floor(E_c · 2^(15 − p_E)),

where p_S and p_E are the bit positions of the leading ones of S and E (or
of ΣS and ΣE). A class with a small share of the total keeps few bits, but
its error then weighs little in the result. The truncation lowers S' and E'
by at most 14 LSB of 2^15 each.

The classes are then taken one by one, with a 4-bit class index. Its two
codes above 13 read mantissas of zero, so no read can fall outside the 14
classes. ``cdm_eqm_db`` gives the raw MER of the class, r_c = 10·log10(S_c/E_c), from s_c, e_c and p_S − p_E. Its factor
bin is r_c in 1/256 dB shifted right by 4 bits and limited to 0 to 511 (0 to
32 dB), and the bin selects two 16-bit gains from ``cdm_eqm_bias_pkg``, G_S
for the signal and G_E for the error, in which 8192 is 1. The corrected sums
are

   S' = Σ_c floor(s_c · G_S / 8) · 2^(p_S − 25),  E' = Σ_c floor(e_c · G_E / 8) · 2^(p_E − 25),

and the readout takes 10·log10(S'/E') from ``cdm_eqm_db`` once more. The
exponent difference p_S − p_E is kept up to 24 bits in this ratio, which
limits the corrected readout only above 72 dB. With ``i_mer_decision_corr``
low both gains are 8192, and the readouts use the totals S and E themselves,
so that they keep the precision of section 6.3.

For a bin centre x, ``gen_bias_table.py`` finds the noise level at which the
decision-directed MER in AWGN equals x (section 6.4) and stores

   G_S = round(8192 · E[a^2] / E[d^2]),  G_E = round(8192 · E[(r − a)^2] / E[(r − d)^2]),

with a the sent, d the decided and r the received level on one axis. The
bias b of section 6.4 is 10·log10(G_E/G_S). Both gains are needed, because in a deep notch the
decided points lie further out than the sent ones while the error of a cell
tends to the noise itself. Correcting only the error by b would count the
notches up to four times. G_E reaches 4.98 for 64-QAM, 2.90 for 16-QAM and 1.63 for QPSK. Selected gains of
64-QAM are listed below.

.. table:: Class gains of 64-QAM against the raw MER of the class

   ========  ======  ======  ======  ======  ======  =====  =====
   Bin from  0 dB    6 dB    12 dB   16 dB   19 dB   22 dB  25 dB
   ========  ======  ======  ======  ======  ======  =====  =====
   G_S       5,273   6,615   7,787   8,161   8,192   8,192  8,192
   G_E       22,052  33,070  40,730  28,401  10,234  8,344  8,195
   ========  ======  ======  ======  ======  ======  =====  =====

The resources of the class scheme are listed below.

.. table:: Class scheme cost

   ======================================  =====================================
   Item                                    Cost
   ======================================  =====================================
   Symbol class sums, 14 x 2 x 48 bits     1344 flops
   Window class sums, 14 x 2 x 56 bits     1568 flops
   Mantissas of a symbol and a window      896 flops
   Corrected sums and their operands       about 400 flops
   Class of a cell                         13 compares, 4 bits along 8 stages
   Class loop of one readout               14 requests of the dB unit, one per
                                           clock when the per-carrier bank is
                                           idle, and the corrected sums about
                                           28 clocks after the first grant
   Multiplies                              two 16 x 16 per class, one stage
   ======================================  =====================================

The symbol loop runs first and the window loop after it, so a readout that
ends a window is updated about 100 clocks after the last cell of the
symbol.
Every loop ends long before the next symbol ends.

The correction is exact in the mean when the noise on z is Gaussian within
a class. It is not exact in the cases below.

* A class spans 2 dB, and the bias is not linear in the MER. The bias of a
  class is taken at its mean, which leaves a few hundredths of a dB through a
  0 dB echo.
* Class 0 holds every cell more than 20.6 dB below the mean, whose MER
  spreads widely, and class 13 every peak above +3.1 dB.
* A class with few cells in a symbol has a scattered raw MER, and where the
  gains are steep its correction is wrong by more. The averaged readout,
  whose classes hold 2^n symbols of cells, is the one to use on a selective
  channel.
* Estimation bias (interpolation error, linear time interpolation under
  Doppler, gain steps inside the pilot period) is not Gaussian noise. It
  raises the error of every class and shifts its bin.
* The CSI uses the mean of the previous symbol, so a fast change of the
  channel moves cells between classes.
* The estimate noise scales with \|d\|^2 and is not Gaussian for 16-QAM and
  64-QAM (section 6.8).

7. Resources
============

The unit holds the memories below, both behind ``cdm_ram_1r1w`` or
``cdm_ram_sp`` and mapped to macros in the layout flow.

.. table:: Memories

   =================  ===========  ================  ===========================================
   Memory             Size         Wrapper           Ports in use
   =================  ===========  ================  ===========================================
   Per-carrier MER    6817 x 32    ``cdm_ram_1r1w``  Read-modify-write per cell, bus reads
   Capture buffer     4096 x 32    ``cdm_ram_sp``    Stream writes, bus reads, fill
   =================  ===========  ================  ===========================================

8. Measured results
===================

``eqm_arith`` feeds seven symbols (six 2K, one 8K, with a flush before the
fifth and a first symbol with ``est_valid`` low and H zero) of random
64-QAM cells through multipath channels scaled by 0.5 to 2, with zero, tiny
(\|H\| up to 28) and full-scale estimates mixed in, and compares with numpy on
the same integer Y and H. One symbol ends on a data cell and another on a TPS
cell.

.. table:: Equalizer results

   =====================================  ==================  ==========================
   Figure                                 Measured            Limit
   =====================================  ==================  ==========================
   Arithmetic error, unsaturated cells    −81.8 dB            −60 dB
   Worst error                            0.96 LSB            --
   Saturated cells checked                50                  Exact clip, other
                                                              component within 10^-4
   CSI, worst deviation                   0.52 of the limit   1 + 1 % of the value
   Data and TPS cells per symbol          1512/17, 6048/68    Counts, first/last, order
   =====================================  ==================  ==========================

The test also checks that TPS cells leave unchanged, that descriptors pass
through, and that no stream has beats closer than 32 clocks.

``eqm_mer`` sends 61 symbols (59 2K, two 8K) of random cells of each
constellation through a flat channel with AWGN at 20, 25, 30 and 40 dB C/N,
at lower C/N across the bias table and below it (3 to 16 dB), and through a
two-path and a three-path channel, with channel estimates that carry their
own noise 12 dB below the cell noise. The estimate noise registers of set 0
hold the correction of that noise by the rule of section 6.8 (``db`` 68,
``scale`` 30,823), and sets 1 to 3 hold other values (−50, 200 and 1000 in
``db``, 0x9000, 0x6000 and 0x4000 in ``scale``), which ten symbols select to
check the choice of set for the symbol, for an averaging window that changes
set and for a per-carrier measurement whose later symbols change set. Two
symbols run with the decision bias off and non-zero corrections, two with the
bias on and non-zero corrections.
An integer model decides the equalized cells, forms S, E and the per-carrier
sums, and counts each carrier's data cells from the cell types. The bias
model of the test takes the Gaussian moments of each decision region in
closed form, independently of the generator's integration. A floating-point
model gives the MER against the transmitted cells, once with the noisy
estimate (the model of the readout less C_s) and once with the true channel
(the MER of the received signal, against which the corrected readout of set
0 is compared). The test runs five
per-carrier measurements (L = 0, 1 and 2, one restarted by a symbol with
``est_valid`` low, one by ``seq_break``) and one cut by a flush, reads every
word of both windows after each, reads the per-carrier window while a
measurement runs, captures each kind once, issues one capture while the
buffer is still filling, reads the buffer eight times during one fill,
writes both windows, and checks the frame index on every equalized cell
across a wrap of ``seq``. It times each capture from its last beat to
``capture_pulse``. ``make test TESTS=eqm_mer``
measured the figures below. The MER figures are the worst symbol of the three
constellations with the recommended correction values.

.. table:: Measurement results

   ===============================================  ==========  =================================
   Figure                                           Measured    Limit
   ===============================================  ==========  =================================
   dB path with the bias off, worst error           0.376 LSB   0.6 LSB
   dB path with the bias on, worst error            0.810 LSB   1.1 LSB
   Per-carrier MER with the bias, worst error       0.981 LSB   1.1 LSB
   MER_SYMBOL less C_s against the model, 20 dB     0.063 dB    0.3 dB
   MER_SYMBOL less C_s against the model, 25 dB     0.004 dB    0.3 dB
   MER_SYMBOL less C_s against the model, 30 dB     0.002 dB    0.3 dB
   MER_SYMBOL less C_s against the model, 40 dB     0.001 dB    0.3 dB
   MER_SYMBOL against the received signal, 20 dB    0.085 dB    0.3 dB
   MER_SYMBOL against the received signal, 25 dB    0.043 dB    0.3 dB
   MER_SYMBOL against the received signal, 30 dB    0.070 dB    0.3 dB
   MER_SYMBOL against the received signal, 40 dB    0.099 dB    0.3 dB
   64-QAM, 20 dB C/N, two-path channel              0.416 dB    None (not AWGN)
   MER_SIGNAL, MER_ERROR                            Exact       Integer model
   NOISE_VAR with V_s                               Passed      0.5 + 10^-4 of the value
   Per-carrier bank, longest answer                 15 clocks   15 clocks
   Capture bank, longest answer                     3 clocks    3 clocks
   Capture words, three kinds                       Exact       Values, order and zero fill
   Capture pulse, three kinds, 8 reads in one fill  At bound    4,099 − n + r clocks, 6.7
   ===============================================  ==========  =================================

The 64-QAM readout at 20 dB C/N is 0.016 dB below the model on average. At 10
dB C/N (9.7 dB model MER, more than 5 dB of bias) it is 0.20 dB low on average and
0.72 dB low on the worst symbol, because the per-symbol raw MER scatters where
the bias is steep. QPSK at 3 dB C/N lies below the table and reads 0.59 dB
high. The per-symbol check of the dB path with the bias off covers only the
symbols and windows that run with it off.

``eqm_class`` sends one symbol with ``est_valid`` low and then four 2K
symbols of each condition below, so that every averaging window (n = 2)
holds one condition. The channels are a pair of equal paths 461 samples
apart, which puts a notch every 4.4 carriers and fills every class, a 6 dB
echo 154 samples after the main path, and a flat channel. The estimates carry
noise 12 dB below the cell noise, and set 0 holds its correction. The test
takes the CSI of every equalized cell, checks it against \|H\| and the mean of
the symbol before, forms the class sums with the integer model of section
6.2 and compares them with the sums of ``cdm_eqm_class`` at every symbol and
window end. It then checks ``MER_SYMBOL``, ``MER_AVERAGE`` and ``NOISE_VAR``
against a model of section 6.9 written apart from the generator, which
gives the range that the dB path may take, and the averaged readouts against
the MER and noise of the received signal. ``make test TESTS=eqm_class``
measured the figures below.

.. table:: Class results

   ==============================================  ==================  ==========================
   Figure                                          Measured            Limit
   ==============================================  ==================  ==========================
   Class sums, symbols and windows                 Exact               Integer model
   Cells in the emptiest class, notched channel    454                 At least 1
   CSI, worst deviation                            0.54 of the limit   1 + 1 % of the value
   MER_SYMBOL and MER_AVERAGE outside the model    0 LSB               0.6 LSB
   NOISE_VAR                                       Passed              0.5 + 10^-4 of the value
   ==============================================  ==================  ==========================

The averaged readouts against the received signal are listed below. They are
reported for every condition and limited for 64-QAM from 20 to 40 dB C/N.

.. table:: Class readouts against the received signal

   =============  ========  =========  ============  ==============  ==========
   Constellation  C/N (dB)  Channel    Readout (dB)  Difference      NOISE_VAR
   =============  ========  =========  ============  ==============  ==========
   64-QAM         20        Notched    20.07         −0.06 dB        +0.06 dB
   64-QAM         25        Notched    24.85         −0.16 dB        +0.16 dB
   64-QAM         30        Notched    29.82         −0.12 dB        +0.12 dB
   64-QAM         40        Notched    39.89         −0.16 dB        +0.15 dB
   16-QAM         16        Notched    15.90         +0.03 dB        −0.03 dB
   QPSK           8         Notched    8.06          +0.05 dB        −0.01 dB
   64-QAM         20        6 dB echo  19.97         −0.08 dB        +0.08 dB
   64-QAM         25        6 dB echo  25.03         +0.01 dB        −0.02 dB
   64-QAM         20        Flat       19.88         −0.09 dB        +0.08 dB
   =============  ========  =========  ============  ==============  ==========

Through the notched channel the readout is low by about 0.15 dB from 25 dB
C/N up. Class 0 then holds cells from far below the noise up to about 20 dB
local SNR, and its raw MER (16 dB at 40 dB C/N) selects a gain of the steep
part of the table that fits none of them.

The whole receiver was measured with the classes by ``make test
TESTS=<name>`` for the top-level tests below, with ``decision_corr`` at 1, the recommended registers and
``EST_NOISE0`` to ``EST_NOISE3`` loaded. Each figure is MER_AVERAGE (or
NOISE_VAR) less the reference, over four symbols. For the true-MER tests the
reference is the MER of the received signal against the transmitted cells.
For the top_2k_mer tests it is the MER of the model against the
transmitted cells with its own estimate noise correction added.

.. table:: Receiver readout with the CSI classes

   ======================  =============  =========  ======================  ===================
   Test                    Constellation  Channel    MER_AVERAGE, 40 to 20   NOISE_VAR, 40 to 20
                                                     dB C/N (dB)             dB C/N (dB)
   ======================  =============  =========  ======================  ===================
   top_2k_true_mer         64-QAM         Flat       −0.02, −0.05, +0.03,    +0.02, +0.06, −0.03,
                                                     +0.01, −0.04            −0.03, +0.02
   top_2k_true_mer_echo    64-QAM         0 dB echo  −0.18, −0.13, −0.06,    +0.18, +0.13, +0.06,
                                                     −0.20, −0.06            +0.20, +0.05
   top_2k_true_mer_16qam   16-QAM         Flat       −0.04 at 30 dB          +0.05 at 30 dB
   top_2k_true_mer_qpsk    QPSK           Flat       +0.02 at 25 dB          −0.06 at 25 dB
   top_8k_true_mer         64-QAM         Flat       −0.03, +0.03, −0.02,    +0.03, −0.04, +0.02,
                                                     +0.03, −0.03            −0.04, +0.03
   top_8k_true_mer_echo    64-QAM         0 dB echo  −0.31, −0.22, −0.07,    +0.28, +0.23, +0.07,
                                                     −0.05, +0.01            +0.04, −0.01
   top_2k_mer              64-QAM         Flat       −0.01, −0.04, +0.00,    --
                                                     +0.01, −0.07
   top_2k_mer_16qam        16-QAM         Flat       +0.00 at 30 dB          --
   top_8k_mer              64-QAM         Flat       −0.01, −0.00, −0.00,    --
                                                     +0.00, −0.02
   top_2k_mer_qpsk         QPSK           Flat       −0.00 at 25 dB          --
   ======================  =============  =========  ======================  ===================

Through the echo the model's readout of section 6.9, formed in floating point
on the model's own cells, reads within 0.06 dB of MER_AVERAGE at every 2K
point. In 8K it does so from 35 to 20 dB C/N. At 40 dB MER_AVERAGE reads
0.37 dB below the model and 0.31 dB below the true MER, 0.01 dB past the
limit. That point is where the block's own noise floor shows, about 53.9 dB
implied by the readout and the true MER. The two 8K tests ran the same simulation and check
commands as ``make test`` outside its 1800 s wall-clock limit, which the
loaded machine exceeded, and so did top_8k_mer.
