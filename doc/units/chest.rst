==========================================
Channel estimator (cdm_chest)
==========================================

1. Design
=========

``cdm_chest`` turns the rotated carriers of each symbol into a channel
estimate for every carrier. It follows the order of the reference chapter
(OFDM for Digital Broadcasting Applications, section 3.3.1): time
interpolation of the scattered pilots first, frequency interpolation second.

Cells of symbol s arrive in ascending carrier order, one per 32 clocks at
most. Each cell is classified as data, scattered pilot, continual pilot or
TPS. Every cell is written into a three-symbol delay memory, and the cell of
symbol s − 3 that it replaces is read out. Each scattered pilot gives a raw
estimate Y·(±3/4), which goes into a pilot history that keeps the two latest
pilot values of every carrier on the pilot grid (k a multiple of 3). From
that history the unit forms a time-interpolated value for symbol t = s − 3
on every grid carrier. The grid values of symbol t are rotated so that the
measured channel extent is centred on zero delay, filtered by a 16-tap real
FIR per output carrier and rotated back. The coefficient set follows the
width of the measured extent. The output stream carries symbol t with the
delayed cell Y, the estimate H, the carrier index and the cell type. On every
second symbol the grid values also go to the FFT as an impulse-response
request, from which the tracking unit measures the extent.

The tracking unit turns every symbol by its common phase, which follows the
power-weighted phase of the channel and swings by tens of degrees per symbol
while one Rayleigh path fades under another. It passes the part of that
phase that bends away from a smooth rate with every cell, as the bend b_s.
The unit turns each pilot back by b_s before its value is taken, so that
time interpolation sees a smoothly turning channel, and turns the estimate
of symbol t by −b_t at the end (section 4.3).

The scattered-pilot phase is found from pilot power summed over four
symbols. Until it is known, and until the pilot history is full, the output
symbols carry ``est_valid`` low and H reads zero.

The unit is built from ``cdm_chest_turn`` (cells turned back by the bend),
``cdm_chest_input`` (classification, delay memory, pilot history, time
interpolation), ``cdm_chest_phase`` (pilot phase),
``cdm_chest_freq`` (rotation, FIR, output) and ``cdm_chest_coef`` (coefficient
bank and bus port). The rotations use the common ``cdm_cordic``.

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ==============  ===  ===================  ======================================================
   Port            Dir  Type                 Function and timing
   ==============  ===  ===================  ======================================================
   i_cell_valid    in   logic                Cell strobe, at least 32 clocks apart
   i_cell          in   ``cell_beat_t``      Rotated carrier. Carriers 0 to K − 1 in order,
                                             ``first`` on carrier 0, ``last`` on K − 1,
                                             ``common_phase`` b_s of the symbol
   i_cell_desc     in   ``desc_t``           Descriptor, sampled with ``first``
   i_pilot_seed    in   11 bits              Pilot PRBS seed, sampled with ``first``
   i_interp_set    in   2 bits               Coefficient set while forced, sampled with ``first``
   i_interp_force  in   logic                Use ``i_interp_set`` whatever the extent
   i_interp_thr0   in   13 bits              Span above which set 1 or higher is used, samples
   i_interp_thr1   in   13 bits              Span above which set 2 or higher is used, samples
   i_interp_thr2   in   13 bits              Span above which set 3 is used, samples
   i_extent        in   ``extent_t``         Measured extent, held value, sampled with ``first``
   i_phase_run     in   4 bits               Run count that moves or drops the pilot phase,
                                             0 acts as 1
   i_cfg_req       in   ``cfg_req_t``        Configuration bus request
   o_cfg_rsp       out  ``cfg_rsp_t``        Answer to ``TABLE_INTERP`` requests only
   o_pos_cp_req    out  ``pos_rd_req_t``     Continual-pilot list read, ``LIST_CONTINUAL``
   i_pos_cp_data   in   ``pos_rd_data_t``    Position of the index requested one clock earlier
   o_pos_tps_req   out  ``pos_rd_req_t``     TPS list read, ``LIST_TPS``
   i_pos_tps_data  in   ``pos_rd_data_t``    Position of the index requested one clock earlier
   o_est_valid     out  logic                Estimate strobe, at least 32 clocks apart
   o_est           out  ``est_beat_t``       Carrier of symbol t with Y, H, the cell type and the
                                             coefficient set
   o_est_desc      out  ``desc_t``           Descriptor of symbol t, valid with every beat
   o_ir_req_valid  out  logic                Request strobe, at least 32 clocks apart
   o_ir_req        out  ``ir_req_beat_t``    Grid value ``data`` at address ``addr``
   o_ir_req_desc   out  ``desc_t``           Descriptor of the symbol s carrying the request
   o_status        out  ``chest_status_t``   Pilot phase state and history fill
   ==============  ===  ===================  ======================================================

``i_pilot_seed``, ``i_interp_set``, ``i_interp_force`` and ``i_phase_run``
carry the register fields of ``CHEST_CFG``, and the thresholds those of ``INTERP_THR0`` and
``INTERP_THR1``. ``i_extent`` comes from the tracking unit.

The position list requests are held from the clock after a cell is captured
until the next cell, so the data may come from a registered read. The list
index returns to 0 on every ``first``. Both lists must be ascending.

3. Numeric formats
==================

All complex values have the unit of the architecture (a unit channel reads
4096). The formats along the path are listed below.

.. table:: Formats

   ==========================  ============================  =============================================
   Quantity                    Format                        Note
   ==========================  ============================  =============================================
   Cell Y                      2 x 16-bit signed             As received
   Bend b_s                    16-bit                        Turns, 2^-16 per LSB
   Cell turned back by b_s     2 x 16-bit signed             Rounded, saturated to ±32767
   Raw pilot estimate          2 x 16-bit signed             round(3·(±Y)/4), sign from the reference
   Pilot history entry         4 x 16-bit signed             Latest and previous raw estimate
   Time-interpolated value     2 x 18-bit signed, 2 frac     Exact weighted sum of two history values
   FIR input                   2 x 16-bit signed             Rotated value rounded to an integer
   Coefficient                 16-bit signed, Q2.13          Range ±4
   Accumulator                 2 x 24-bit signed, 2 frac     Each product rounded to 2 fraction bits
   Centre delay                16-bit unsigned               Fraction of Nu, 2^-16 per LSB
   Rotation angle              16-bit                        Turns, 2^-16 per LSB, (k·c) mod 2^16
   Estimate H                  2 x 16-bit signed             Rounded, saturated to ±32767
   ==========================  ============================  =============================================

Estimates saturate when a component of the interpolated channel passes about
±32767, which is eight times the unit channel.

4. Operation
============

4.1 Cell classification
-----------------------

Carrier k of symbol s is a scattered pilot when (k − 3·(s mod 4)) mod 12 = 0,
where s mod 4 is the transmitter's phase. It is a continual pilot or a TPS
carrier when it equals the next unused entry of the matching position list
(45 or 177 continual pilots, 17 or 68 TPS carriers in 2K or 8K). TPS takes
precedence over continual, and continual over scattered, in the reported
type. Continual pilots are not used for estimation.

The pilot reference comes from the sequence X^11 + X^2 + 1. The register has
stages 1 to 11, stage i + 1 loaded from bit i of ``i_pilot_seed`` on every
``first``, the output taken from stage 11 and stage 11 XOR stage 9 fed into
stage 1. It advances once per carrier, starting with the bit of carrier 0.
Bit 0 means a pilot of +4/3 and bit 1 a pilot of −4/3, so the raw estimate is
Y·(+3/4) or Y·(−3/4). Y is here the cell turned back by the bend of its
symbol, Y·exp(+j2π·b_s), as section 4.3 describes.

4.2 Scattered-pilot phase
-------------------------

For every symbol the unit sums \|Y\|^2 / 2^12 over the grid carriers on each of
the four offsets o = (k/3) mod 4, leaving out continual pilots and TPS
cells. Hypothesis h says that the newest symbol has phase h. Its metric is the
sum of the offset h of the newest symbol, h − 1 of the one before, h − 2 and
h − 3 of the two before that. The largest metric wins (ties go to the lower
h).

The first time four symbols are available, the winner is taken as the phase
of the newest symbol, and ``pilot_phase_ok`` is set. After every later symbol
the held phase is advanced by one and compared with the new winner. The
symbol disagrees when the winner of the raw sums over its window differs from
the advanced held phase.

A disagreeing symbol continues the run when it is the first of the run or
when its winner is one more than the winner of the disagreeing symbol before
it, which is what a phase that has moved gives. It is strong when its
winning metric is at least 3/2 of the metric of the advanced held phase. A
continuing strong symbol adds 2 to the run count, and every other
disagreeing symbol adds 1. The rules below follow, with R the value of
``i_phase_run`` (``CHEST_CFG.phase_run``, 4 at reset, 0 acting as 1).

.. table:: Phase decision after each symbol

   ==================  ================================  ==========================================
   Phase state         Symbol                            Result
   ==================  ================================  ==========================================
   Held                Agrees                            Phase advanced, run cleared
   Held                Disagrees, count stays below R    Phase advanced, run counted
   Held                Disagrees, count reaches R, and   Phase moved to the winner,
                       each symbol of the run continued  ``pilot_phase_ok`` kept, run cleared,
                                                         history count restarted
   Held                Disagrees, count reaches R, and   Phase dropped and the winner taken,
                       a symbol of the run did not       ``pilot_phase_ok`` cleared,
                       continue                          ``pilot_phase_fail`` set, run cleared
   Dropped             Agrees                            Phase advanced, ``pilot_phase_ok`` set,
                                                         ``pilot_phase_fail`` cleared
   Dropped             Disagrees                         The winner is taken
   ==================  ================================  ==========================================

During a run the held phase goes on being used. ``pilot_phase_ok`` stays
set, the descriptors and the classification carry the held phase, and the
history count is not restarted.

A symbol missing from the ADC stream moves the transmitter's phase by one
against the held phase and changes nothing else, so its run continues one
phase. The phase is then moved in place, and the symbol after the move is
classified at the new phase and counted as the first of a new history. Pilots
classified at the held phase during the run are not used for any output that
carries ``est_valid``, which returns with output t = m + 4 for a move decided
after symbol m, as after the first decision. ``pilot_phase_fail`` stays clear
and no mark is put on the decoded stream, so the lock state machine and the
outer decoder see only the outputs without ``est_valid``. On a flat channel
the second symbol after the missing one ties the two phases, the new phase
wins the third by about 1.3 times the metric of the held phase and is strong
from the fourth on, at about 1.78. With R = 4 the move is therefore decided
after the fourth symbol when the tie disagrees and after the fifth when it
does not.

A run whose winners do not continue one phase drops the phase at the symbol
that brings the count to R. Only this sets ``pilot_phase_fail``, which is what the lock state
machine reads. The unit relocks after a fade without a flush. The history
count restarts with every symbol that starts while ``pilot_phase_ok`` is
low, so ``est_valid`` returns seven symbols after the phase.

Summing over four symbols is what holds the decision under a steady 0 dB echo
at Nu/4, where \|H\|^2 is 4, 2, 0 and 2 on the four offsets and a one-symbol
test picks the wrong phase on three symbols of four. A change that is flat
across the offsets, such as a gain step on a flat channel, scales every
hypothesis alike and cannot change the winner. The same echo switched on or
off inside the history can make a wrong phase win for up to two symbols in a
row. A history of two symbols before a switch-on and two after it gives 7.1
for the right phase against 8 for a wrong one, in units of the power of one
offset of one symbol without the echo, which is weak evidence. In the cases of
section 8 such a winner reaches at most 1.34 of the held phase's metric. The
reset value of R holds the phase through a run of two weak symbols with one
symbol to spare.

The decision for symbol s − 1 is ready 12 clocks after its last cell, before
the first cell of symbol s. Classification of scattered pilots starts with
the first symbol after the decision.

4.3 Time interpolation
----------------------

The pilot history keeps, for each grid carrier, the latest raw estimate A
(from symbol s − r with r = (phase(s) − o) mod 4) and the previous one B
(from symbol s − r − 4). A scattered pilot of symbol s moves A to B and
writes its raw estimate to A. The value of symbol t = s − 3 is

   G = (d·A + (4 − d)·B) / 4,  d = r + 1,

kept with two fraction bits, so only shifts and adds are used.

A gain step of the front end travels in the descriptor of the first symbol
q taken at the new gain (``gain_step``, with ``gain_ratio`` k and
``gain_inverse`` 1/k, both 2^-14 per LSB). The data cell of t was taken at
the gain of t, so each pilot is brought to that gain before it is weighted.
A pilot of symbol u is multiplied by k when u < q ≤ t, by 1/k when
t < q ≤ u, and passes unchanged otherwise:

   G = (d·f_A·A + (4 − d)·f_B·B) / 4.

The common phase c_s that the tracking unit takes off symbol s follows the
power-weighted phase change of the continual pilots. Under Rayleigh fading
that phase turns fastest where the paths cancel, by up to 24° from one
symbol to the next at 99 Hz in 2K, while the channel of each carrier still
turns smoothly. Linear interpolation over four symbols of pilots that carry
such a phase misses the channel by −9 dB where it would miss it by −13 dB
without it. The tracking unit therefore splits c_s into a smooth phase ĉ_s,
which turns at the mean rate of the last passes and holds the residual of
the carrier loop, and the bend b_s = c_s − ĉ_s (tracking unit datasheet,
section 4.4). Every cell is turned by +b_s in a CORDIC of its own before it
enters the unit's pipeline, and only the pilot values take the turned cell.
The delayed cell Y and the pilot power keep the cell as received. The pilot
history so holds the channel with ĉ_s alone taken off, and the estimate of
symbol t is turned by −b_t in the rotation back of section 4.4, which puts
it in the frame of the cell Y of t. The pilots must not be turned back by the
whole of c_s. After a carrier step the loop's residual turns the cells by
tens of degrees a symbol for many symbols, which linear interpolation over
four symbols cannot follow, and it stays in ĉ_s.

The factors follow from the steps of symbols s − 6 to s, which the unit keeps
from their descriptors. The front end spaces its steps by at least 8 windows,
so at most one of these symbols carries a step and each factor is 1, k or
1/k. Each product is rounded to an integer and saturated to ±32767 in a
stage of its own. A factor of 1 is 2^14 exactly, so a symbol with no step
nearby is interpolated bit for bit as without the scaling.

4.4 Frequency interpolation
---------------------------

Output carrier k = 3m + φ uses the 16 grid values w0 to w0 + 15 with
w0 = min(max(m − 7, 0), M − 15), where M is the last grid index (568 in 2K,
2272 in 8K). Its position in the window is p = k − 3·w0, from 0 to 45. In the
middle of the band p is 21, 22 or 23 for φ = 0, 1, 2. The band edges use the
other positions, so each edge carrier has its own taps.

Before filtering, grid value G(m) is rotated by exp(+j2π·3m·c) and the FIR
output of carrier k by exp(−j2π·k·c), where c is the centre delay as a
fraction of Nu (section 4.6). The estimate is

   H(k) = exp(−j2π·(kc + b_t)) · Σ_i coef(set, p, i) · exp(+j2π·3(w0 + i)·c) · G(w0 + i).

The sixteen products of a carrier take sixteen clocks on one pair of
multipliers.

4.5 Output
----------

The output carries symbol t = s − 3 in carrier order with ``first`` on
carrier 0 and ``last`` on K − 1. ``y`` is the cell of symbol t exactly as it
was received. The first three symbols after a flush produce no output.

The output descriptor is the one that symbol t arrived with, changed as
below.

.. table:: Descriptor fields set by the unit

   ==================  ============================================================================
   Field               Value on symbol t
   ==================  ============================================================================
   sym_idx             Transmitter phase of t (0 to 3) once the phase is known, otherwise as
                       received
   pilot_phase_ok      Phase known and not failed when symbol t + 3 started
   est_valid           pilot_phase_ok and at least 7 classified symbols up to t + 3
   ==================  ============================================================================

The gain fields of symbol t pass through unchanged.

With a sequence starting after a flush, the phase is decided after symbol 3,
so outputs from t = 1 carry ``pilot_phase_ok`` and outputs from t = 7 carry
``est_valid``. Every estimate of a symbol with ``est_valid`` low is zero.

``est_valid`` cannot rise earlier. Symbol t is interpolated between the
pilots of each grid carrier before and after it, which lie as far as t − 3
and t + 3, so the seven symbols t − 3 to t + 3 must all have been classified.
Classification starts with the symbol after the phase decision (symbol 4),
because the pilots of the four symbols before it cannot be told from data
until the phase is known, and they are not kept. Output t = 7 therefore
leaves while symbol 10 enters, seven symbols after the decision.

4.6 Coefficient set and centre
------------------------------

The set and the centre delay are chosen when symbol s starts and apply to
output symbol t. They follow the held extent of section 4.8, which widens
at once but narrows only after a run of narrower measurements or after a
move of the reading. While
``i_extent.valid`` is high and ``i_interp_force`` is low, the set is the
number of thresholds that the held span exceeds:

   set = [span > thr0] + [span > thr1] + [span > thr2].

Firmware forces ``i_interp_set`` by setting ``CHEST_CFG.interp_force``.
Unforced, an extent that has not been measured counts as wider than every
threshold, so set 3 serves from reset or flush until the tracking unit has
measured a profile. This lets the reset values of the registers work with
sets whose extents grow with the set number. Every estimate of symbol t
carries the set that formed it (``interp_set``), from which the equalizer
takes the estimate noise correction of its readouts.

While ``i_extent.valid`` is high the centre delay is the middle of the
held extent. Otherwise c is the centre word of the set (section 5).

4.7 Impulse-response request
----------------------------

From the first symbol s whose output symbol t has ``est_valid``, every second
symbol carries a request, during its own input: the time-interpolated grid
values of symbol t, in the frame of the cells turned back by b_t (section 4.3),
rounded to integers and saturated to ±32767, at
addresses 0 to M in ascending order, ``first`` on 0 and ``last`` on M. A beat
follows its grid carrier's cell by 10 clocks, so beats are at least 32 clocks
apart and the last leaves 10 clocks after the last cell of s. The request
descriptor is that of symbol s with ``sym_idx`` set to the phase of s and
``pilot_phase_ok`` and ``est_valid`` set. A sequence break or a flush
restarts the alternation with the history.

The status port gives the state after the latest decision.

.. table:: Status

   ================  ===============================================================
   Field             Meaning
   ================  ===============================================================
   pilot_phase_ok    Phase decided and every check since has agreed
   pilot_phase_fail  A check disagreed and no check has agreed since
   est_valid         Output symbol t = s − 3 of the symbol s now entering has est_valid
   ================  ===============================================================

4.8 Extent hold
---------------

A path in a Rayleigh fade can stay below the extent level for longer than
the tracking unit holds its edges. The measured extent then shrinks to the
other paths, and a set narrowed onto them interpolates the faded path badly
when it returns. The unit therefore keeps its own held extent, which takes a
wider measurement at once and a narrower one only after ``NARROW_RUN``
symbols in a row (64, which is 32 profiles at one profile every second
symbol).

The measured extent is moved from the window frame into the rotated frame.
The rotator turns carrier k by +2π·(k − (K−1)/2)·W/Nu, so a path lies W
samples earlier in the rotated frame than in the window frame of its symbol.
With the window shift ``i_extent.shift`` of the window that produced the
extent, the measured centre and width in units of 2^-16·Nu are

   c_m = ((i_extent.centre − i_extent.shift) mod Nu)·2^16/Nu,
   w_m = i_extent.span·2^16/Nu,

and the measured first edge is f_m = (c_m − w_m/2) mod 2^16. The held extent
has a first edge f_h, a width w_h and a run count n. Its span in samples is
w_h·Nu/2^16, and its centre c = (f_h + ⌊w_h/2⌋) mod 2^16 is the centre delay
of section 4.6. Because the rotated frame does not move with the window, the
held extent stays right through a window move or a jump of the tracking
unit, and so do the pilots in the history, which were rotated into the same
frame.

The held extent is updated when a symbol starts that has an output symbol,
so from the fourth symbol after a flush. S_m is the set of the measured span
and S_h that of the held span, both by the unforced rule of section 4.6. The
rules below apply in order.

.. table:: Held extent update

   ==========================================  ====================================================
   Condition                                   Held extent and run count
   ==========================================  ====================================================
   ``i_extent.valid`` low                      Cleared, n = 0
   ``i_extent.reread`` high                    Measured extent, n = 0
   No held extent, or S_m ≥ S_h                Measured extent, n = 0
   S_m < S_h and n = NARROW_RUN − 1            Measured extent, n = 0
   S_m < S_h and the union reaches Nu/2        Measured extent, n = 0
   S_m < S_h otherwise                         Union, n + 1
   ==========================================  ====================================================

The union is the shortest arc that covers both extents. With
a = f_m − f_h taken modulo 2^16 into −2^15 to 2^15 − 1, it runs from
f_h + min(0, a) to f_h + max(w_h, a + w_m), and it reaches Nu/2 when its
width is 2^15 or more. While a narrower extent is held off, the held set
therefore also covers a narrow extent that lies outside it, such as a path
that has moved. A measurement of the held set or a wider one ends the run.
A reset, a flush or a low ``i_extent.valid`` clears the held extent, and set 3
serves again until the next profile. ``i_interp_force`` selects the set
only, and the hold and the centre run as without it.

The hold is meant for paths that fade, not for a new reading of the profile.
When the reading check of the tracking unit moves its anchor (tracking
datasheet, section 6.7), paths of the new reading can lie a whole profile
period from where the old reading placed them. A union of the two readings
would then keep a set and a centre that fit neither for ``NARROW_RUN``
symbols. The first extent after such a move carries ``i_extent.reread``, and
the held extent takes the measurement at once with n = 0. The set and the
centre then follow the new reading from the next symbol that starts.

5. Coefficient table
====================

The coefficients are in a bank of 2,048 words of 32 bits, ``TABLE_INTERP`` on
the configuration bus. Each of the four sets takes 512 words. Word addresses
are formed as below.

.. table:: Word address

   ========  =========================================================================
   Bits      Meaning
   ========  =========================================================================
   10:9      Set, selected by ``i_interp_set``
   8:3       Position p, 0 to 45 (46 to 63 unused)
   2:0       Tap pair j, 0 to 7
   8:0       511 holds the set's centre delay
   ========  =========================================================================

A tap word holds tap 2j in bits 15:0 and tap 2j + 1 in bits 31:16, both Q2.13.
Tap i multiplies grid value w0 + i. The centre word holds c·2^16 in bits 15:0
and zero above. Words 368 to 510 of a set are free. The taps of one position
should sum to 1 for a unit gain on a flat channel.

The bank answers requests whose ``table_id`` is ``TABLE_INTERP`` and ignores
the others. A request is served in a clock the datapath leaves free. The FIR
reads the bank on every second clock of its sixteen, and the centre word is
read once per symbol, so a request waits two clocks at most before it is
served. ``ready`` rises one clock after the serving clock and lasts one clock,
with the read data. The longest measured time from ``valid`` to ``ready`` is
5 clocks against ``BANK_WAIT_MAX`` = 16. Reads at addresses 2,048 and above
return zero and writes there are ignored, both with ``ready``. The table is
kept through a flush. Writing a set that is in use changes the estimates of
the carriers that read the changed words.

The team's own sets are written by ``dv/tests/cases/gen_interp.py`` into
``dv/tests/cases/interp_sets.hex``. Each is a least-squares design, with a
ridge of 10^-6, for delays spread uniformly over an extent centred on c. The
ridge makes each set the solution of least noise gain for its extent, and the
noise gain grows with the extent, so the narrowest set that holds the
channel gives the best estimate. The sets and their use with the reset
thresholds are listed below. The noise gain g_s is the estimate noise over
the cell noise on the data cells in 2K, by the rule of the equalizer
datasheet (section 6.8).

.. table:: Team coefficient sets

   ===  ======  ========  =======  ======================================================
   Set  Extent  Centre c  g_s      Use with the reset thresholds (32, 64, 256)
   ===  ======  ========  =======  ======================================================
   0    Nu/32   Nu/64     0.0917   Spans up to 32 samples (Nu/64 in 2K)
   1    Nu/16   Nu/32     0.1312   Spans up to 64 samples
   2    Nu/8    Nu/16     0.2106   Spans up to 256 samples
   3    Nu/4    Nu/8      0.3563   Longer spans, up to the guard 1/4 in 2K and 8K
   ===  ======  ========  =======  ======================================================

The extents grow with the set number, as the thresholds of section 4.6 choose
it. No set is wider than Nu/4, because a wider one falls short of the −50 dB
interpolation budget (about −47 dB at 9Nu/32 for a 0 dB echo at 0.9 of the
2K guard, in the floating-point model). Until the first profile is measured,
set 3 applies with its own centre, which covers delays from 0 to the guard
length at 1/4.

Set 0 serves spans up to Nu/64 in 2K. Its extent of Nu/32 leaves a margin of
Nu/128 (16 samples in 2K) on either side of such a span for window moves and
the level at which the extent is measured. In 8K the same thresholds in
samples are four times narrower against Nu, so every set has four times the
margin. Against the taps' own design, a single path up to 32 samples from
the centre is interpolated with an error of at most −64.8 dB at the worst
position of the window (−75.3 dB in mid-band), and one at 40 samples with
−44.8 dB (−60.0 dB in mid-band), computed from the quantized taps. Set 0
lowers the estimate noise from 0.131 to 0.092 of the cell noise against set
1, and the equalized MER on a flat channel rises by 0.15 dB (from 0.535 to
0.383 dB below the MER of the received signal).

A narrow set relies on the extent level. A path below ``TIM_CFG.level``
(12 dB below the peak at reset) adds nothing to the span, and outside set 0's
extent it is interpolated badly. In 2K a path 12 dB down at 64 samples from
the centre leaves −32 dB of interpolation error with set 0, against −77 dB
with set 1, and one at 96 samples −16 dB against −34 dB (mid-band, computed
from the quantized taps). Where such echoes are expected, firmware lowers
``TIM_CFG.level`` (for 16-QAM and 64-QAM to the value given in the interface
specification, section 4.4) or sets ``thr0`` to 0, which returns spans up to
64 samples to set 1.

6. Latency and memories
=======================

Output carrier k of symbol t leaves 1,538 clocks after input carrier k of
symbol t + 3 when cells arrive every 32 clocks. This is the 1,512 clocks
measured in ``chest_echo`` before the FIR product was split into a multiply
stage and a rounding stage, plus those two stages, the three stages of the
gain-step scaling and the 21 stages of the turning CORDIC at the input,
and has not been measured again. The CORDIC takes fewer clocks than the
spacing of the cells, so the descriptor and the inputs sampled with ``first``
are held in a register from the input ``first`` until the turned cells have
left it. The clock counts of section 4 run from the turned cell, which leaves
the CORDIC 21 clocks after the input cell. Most of this is the wait for the 16 grid values at the low band edge, which
then holds the output 47 carriers behind the input. The delayed cells wait in
a FIFO of 64 entries, of which at most 46 were seen in use.

The unit uses the memories below.

.. table:: Memories

   ========================  ==============================  ====================
   Memory                    Size                            Wrapper
   ========================  ==============================  ====================
   Data delay                3 x 6,817 x 32                  ``cdm_ram_sp``
   Pilot history             2,273 x 64                      ``cdm_ram_sp``
   Coefficient bank          2,048 x 32                      ``cdm_ram_sp``
   Grid buffer               64 x 32                         ``cdm_ram_1r1w``
   Delayed cell FIFO         64 x 34                         ``cdm_fifo``
   Symbol queue              4 x 60                          ``cdm_fifo``
   ========================  ==============================  ====================

The delay memory is read in the clock after a cell is captured and written
with the new cell in the next clock, at slot (s mod 3) · 6,817 + k.

7. Flush, breaks and errors
===========================

A flush clears every state, the phase decision, the disagreement run and the
history count, but not the coefficient bank. The memories are not cleared;
their contents are overwritten before they are used again. A descriptor with
``seq_break`` on ``first`` restarts the phase search, the disagreement run and
the history count as a flush does, while the delayed cells keep flowing, so a
gap in the symbol sequence gives ``est_valid`` low until the history has
refilled.

``i_phase_run`` is compared at every decision, so a new value applies from the
next symbol. A value at or below the run already counted ends the run at the
next disagreeing symbol.

A change of mode between symbols needs a flush, because the three symbols
in the delay memory were stored for the other carrier count.

The assertions below flag inputs that break the rules of section 2.

.. table:: Assertions

   ============================  =======================================================
   Assertion                     Condition
   ============================  =======================================================
   a_cell_spacing                Cells closer than 32 clocks
   a_carrier_order               Carrier not 0 on ``first`` or not one more than the last
   a_last_carrier                ``last`` on a carrier other than K − 1
   a_phase_ready                 A symbol starts before the phase decision of the last
   a_grid_room, a_delay_room     Grid buffer or delayed-cell FIFO overrun
   a_bus_answer                  A ``TABLE_INTERP`` request unanswered after 16 clocks
   a_bus_held                    A request changed before ``ready``
   a_ready_to_held_request       ``ready`` with no request held
   a_output_spacing              Estimates closer than 32 clocks
   a_union_covers                A held union of a lower set than the measured extent
   ============================  =======================================================

8. Measured results
===================

The tests feed noiseless cells built by their own generator directly, with no
FFT, every 32 clocks with no gap between symbols, and compare with a
floating-point estimator that follows sections 4.1 to 4.4 with the table's
coefficients. The quantization error is the hardware estimate against that
model, and the interpolation error is the model against the true channel,
both as mean power below a unit cell over every carrier of every valid
symbol. The channels have three paths with gains 1, 0.8 and 0.6 spread over
0.9 of the guard and centred on half the guard.

.. table:: Results

   ==================  ==============================  ===============  ===========  ==========
   Test                Case                            Quantization     Interp.      Total
   ==================  ==============================  ===============  ===========  ==========
   chest_echo          2K, guard 1/4, set 3            −74.1 dB         −71.1 dB     −69.3 dB
   chest_echo          8K, guard 1/4, set 3            −74.6 dB         −70.5 dB     −68.7 dB
   chest_echo          2K, guard 1/8, set 2            −74.1 dB         −77.5 dB     −72.3 dB
   chest_echo          2K, guard 1/4, set 3, gain      −73.4 dB         −70.6 dB     −68.4 dB
                       step of 0.5 dB at symbol 10
   ==================  ==============================  ===============  ===========  ==========

The budgets are −60 dB for storage quantization and −50 dB for frequency
interpolation inside the extent. In the gain-step case every symbol from 10
on is received 0.5 dB louder, symbol 10 carries the step (ratio 17355 and
inverse 15467), and the error of each output symbol is taken against the
channel at its own gain. The seven valid outputs, t = 7 to 13, all lie within
three symbols of the step. The floating-point model with the pilots left
unscaled gives −42.7, −35.7, −31.2, −31.2, −35.6 and −42.6 dB on outputs 7
to 12 of the same capture, against −71.1 to −70.6 dB with the scaling. ``chest_echo`` also checks the three-symbol
delay, the descriptor fields of section 4.5, every cell type, zero estimates
while ``est_valid`` is low, a flush in mid-symbol, and the bank under random
reads and writes while the datapath runs.

``chest_common_phase`` feeds 40 symbols of 2K guard 1/4 through two paths
256 samples apart whose gains are sums of tones at up to 0.0277 cycles per
symbol (99 Hz). The first path fades deeply near symbol 20, where the
power-weighted common phase swings by 18.3° from one symbol to the next. The
generator takes c_s off every cell as the tracking unit does and gives the
unit the bend b_s of tracking unit datasheet section 4.4, formed in floating
point. The model interpolates the cells turned back by b_s with set 3 and
turns each estimate by −b_t. ``make test TESTS=chest_common_phase`` gave the
figures below over the 30 valid outputs.

.. table:: Results of chest_common_phase

   ===============================================  ===========  ===========
   Figure                                           Measured     Limit
   ===============================================  ===========  ===========
   Estimate against the model, worst output         −72.0 dB     −55 dB
   Model estimate in the rotated frame, worst       −17.3 dB     above −55 dB
   ===============================================  ===========  ===========

The second row is the estimate that a unit blind to the bend would form,
taken against the model, and shows that the stimulus tells the two frames
apart. At the fade (outputs 19 to 22) it misses the true channel by −16.5 to
−22.1 dB, where the estimate on the turned cells misses it by −32.1 to
−36.6 dB. The block's estimate must also stay within 0.5 dB of the model's
error against the true channel on every output, and does.

``chest_pilot_phase`` feeds cells built the same way and compares every
output descriptor (``pilot_phase_ok``, ``est_valid``, ``sym_idx``) and the
status at the start of every symbol with a model of section 4.2 driven by the
offset powers of the same cells. The expected phase is the transmitter's
own. It runs the cases below at guard 1/4, where the echo at the guard length
is the echo at Nu/4.

.. table:: Cases of chest_pilot_phase

   =====================  ================================================  ===
   Case                   Channel and transmitter                           R
   =====================  ================================================  ===
   echo (2K and 8K)       Steady 0 dB echo at Nu/4                          4
   switch on, off         2K, 0 dB echo at Nu/4 switched on or off before   4
                          symbol 6, with the switch at each of the four
                          transmitter phases (8 cases)
   gain up, down, dip     2K, flat channel, 20 dB step up or down at        4
                          symbol 6, or symbol 6 alone 20 dB down
   jump                   2K, echo at Nu/4, transmitter skips one symbol    2, 3, 4, 6
                          before symbol 7, no sequence break
   jump 8K                8K, echo at Nu/4, skip before symbol 7            4
   jump flat              2K, flat channel, skip before symbol 7            4
   removed twice          2K, echo at Nu/4, skips before symbols 7 and 10   4
   removed and repeated   2K, echo at Nu/4, phase steps 2, 2, 0, 2, 2, 0    4
                          from symbol 7
   break                  2K, echo at half the guard, skip and sequence     4
                          break on symbol 7
   =====================  ================================================  ===

``make test TESTS=chest_pilot_phase`` gave the results below. In every case
the flags and ``sym_idx`` of every output symbol and the status of every
symbol equal the model's.

.. table:: Results of chest_pilot_phase

   =====================  ==============================================================
   Case                   Result
   =====================  ==============================================================
   echo                   A one-symbol decision is wrong on 75 % (2K) and 70 % (8K) of
                          the symbols. The phase is never dropped or moved, and every
                          output symbol after the first carries the transmitter's phase.
   switch on, off         The winner disagrees for two symbols in a row in three of the
                          eight cases, at most 1.34 of the held phase's metric. The phase
                          is never dropped or moved, and every output symbol after the
                          first carries the transmitter's phase.
   gain up, down, dip     No disagreeing symbol, the phase is never dropped or moved
   jump                   Moved in place after symbol 9 (R = 2 and 3), 10 (R = 4) and
                          11 (R = 6, two strong symbols) with ``pilot_phase_ok`` held
                          and ``pilot_phase_fail`` clear, ``est_valid`` back at output
                          m + 4 for a move after symbol m
   jump 8K, jump flat     Moved after symbol 11 and 10
   removed twice          Moved after symbols 11 and 13
   removed and repeated   Dropped after symbol 11, then decided again with
                          ``pilot_phase_ok`` set and ``pilot_phase_fail`` clear
   break                  Restart at the break and the new phase decided
   =====================  ==============================================================

``chest_extent`` runs eight 2K cases at guard 1/4 with a window shift W of
300 samples on every symbol, so the channel sits 300 samples off every set's
own centre in the rotated frame. Six cases pass a 0 dB echo at 0.9 of the
guard, centred on half the guard in the window frame. The extent is given as
measured (centre 256, span 461) or not measured, and the thresholds and the
force bit select each set in turn. The last two cases pass a 0 dB echo of 30
samples (Nu/64 less two samples) and give its extent as measured, with the
centre on the paths (short) or 12 samples off them (short_offset), so that
the reset thresholds choose set 0. Every case is compared with the
floating-point estimator of the set and centre that sections 4.6 and 4.8
prescribe, so a wrong set or centre shows as an error near 0 dB. The requests
of every case are checked against a floating-point time interpolation for
their symbols, addresses, flags and ``sym_idx``.

Four more cases give the extent symbol by symbol and test the hold of
section 4.8 with the reset thresholds, the first three on the same echo at
0.9 of the guard.
The bench works out the held extent of every symbol by the rules of that
section and compares every valid output symbol with the estimator of its own
set and centre. In hold the extent reads the last path alone (span 2) from
symbol 5 to 60, both paths for symbols 61 to 63 and the last path again from
64 to 73. Neither run reaches ``NARROW_RUN``, although the two together
would, so set 3 must serve every output. In narrow the last path alone is
read from symbol 5 on, and set 0 on that path must take over at output 65,
the 64th such symbol. In union a span of 40 samples at 256 (set 1) is
followed by extents of 30 samples centred at 491 from symbol 5 and at 21
from symbol 21. Both are set 0, and each union crosses the set-2 threshold,
so set 3 must serve from output 2 on, centred on the union. In reread two
0 dB paths 250 samples apart are read first as the alias at the profile
period (span 433 and centre 341 samples early, set 3) and from symbol 14 on
as they are (span 250, set 2), with ``reread`` set on symbols 14 and 15.
Set 2 on the true reading must serve from output 11 on, and the total error
of those outputs must stay inside the −50 dB budget.
``make test TESTS=chest_extent`` measured the figures below.

.. table:: Results of chest_extent

   ============  =========  ===========  ====  ============  ===========  ==========
   Case          Measured   Thresholds   Set   Quantization  Interp.      Total
   ============  =========  ===========  ====  ============  ===========  ==========
   centred       yes        32/64/256    3     −72.9 dB      −68.0 dB     −66.7 dB
   unmeasured    no         32/64/256    3     −73.6 dB      ·            ·
   set1          yes        100/–/–      1     −74.3 dB      ·            ·
   set2          yes        100/200/–    2     −73.9 dB      ·            ·
   set3          yes        100/200/300  3     −72.9 dB      −68.0 dB     −66.7 dB
   forced        yes        100/200/300  1     −74.3 dB      ·            ·
   short         yes        32/64/256    0     −74.8 dB      −76.4 dB     −72.5 dB
   short_offset  yes        32/64/256    0     −74.4 dB      −74.2 dB     −71.5 dB
   hold          yes        32/64/256    3     −72.9 dB      −68.0 dB     −66.7 dB
   narrow        yes        32/64/256    3, 0  −73.0 dB      ·            ·
   union         yes        32/64/256    3     −72.9 dB      ·            ·
   reread        yes        32/64/256    3, 2  −73.5 dB      ·            −71.4 dB
   ============  =========  ===========  ====  ============  ===========  ==========

A dash stands for 8191. The unmeasured case has ``interp_set`` = 2 and the
forced case 1. The unmeasured case runs on set 3 at its own centre, 300
samples off the channel, and its total error (0 dB) is not meaningful, nor
are the interpolation and total errors of the sets narrower than the echo,
which are left out, and so are those of narrow, whose set 0 from output 65
holds only the last path. The total error of reread is taken over the outputs
from 11 on, because the alias reading before them centres set 3 away from
the paths. Centring on the measured extent keeps the centred
case, and set 0 both short cases, inside the −50 dB budget with the reset
thresholds, and the hold keeps the hold case there. The first eight cases
hold three valid output symbols and two requests each, and hold, narrow,
union and reread hold 64, 66, 30 and 20 valid output symbols. ``chest_echo`` forces its
sets.

In AWGN the estimate carries part of the cell noise. Pilots scaled by 3/4
give (3/4)^2, the linear time weights average 11/16 over the four values of
d, and the taps of the Nu/16 set (set 1) sum in square to 0.344 on average
over the carriers of a 2K symbol. The estimate error is therefore 0.133 of
the cell noise (−8.8 dB) in 2K and 0.132 in 8K, and 0.131 on the data cells
alone, which lowers the equalized MER on a flat channel by 0.54 dB. With set
0 (Nu/32) the error is 0.092 of the cell noise and the loss 0.38 dB. The
equalizer removes this loss from its readouts (equalizer datasheet, section
6.8).
``top_2k_chest_noise`` measures it on the whole receiver, 2K 64-QAM at 30 dB
C/N with no echo, from the boundary streams of 23 symbols, against a gain and
delay fitted to each symbol's own cells. It compares the result with the
reference model on the same capture, whose frequency interpolation follows
section 4.4 with the same sets and the set chosen by its own extent. Both
used the Nu/32 set 0, as the ratio shows (0.092 or −10.4 dB by the rule of
section 5, against −8.8 dB for set 1). With the Nu/16 set the block measured
−8.64 dB and the model −8.65 dB.

.. table:: Estimate error in AWGN, top_2k_chest_noise

   ===============  ==========  ==============  ==========
   Receiver         Cell noise  Estimate error  Ratio
   ===============  ==========  ==============  ==========
   Block            −29.67 dB   −39.88 dB       −10.21 dB
   Reference model  −29.64 dB   −39.85 dB       −10.21 dB
   ===============  ==========  ==============  ==========

The test passes when the two ratios agree within 0.5 dB.
