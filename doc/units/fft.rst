==========================================
FFT (cdm_fft)
==========================================

1. Design
=========

``cdm_fft`` is an in-place, memory-based transform for 2K and 8K symbols. It
holds two symbol buffers. One buffer fills with the FFT window of symbol n+1
while the other is transformed and read out for symbol n. A transform is a
sequence of decimation-in-frequency stages: one radix-2 stage on the top
address bit, then radix-4 stages, six in 8K and five in 2K. Every stage reads
a group of four words in one clock and writes the results back to the same
addresses in another clock, so the unit spends 2 clocks per radix-4
butterfly (or per pair of radix-2 butterflies). Groups are pipelined, with
six in flight. Block floating point scales each stage by a power of two
chosen from the largest magnitude of the stage input. The read-out removes
the symbol's block exponent, so every symbol leaves at the fixed scale of
section 3.

Read-out makes two passes over the finished buffer. The pilot pre-pass emits
the continual-pilot bins in list order. The carrier pass then emits the K
active carriers in ascending order at one carrier per ``CARRIER_SLOT`` (32
clocks).

A third memory holds the impulse-response request of the channel estimator.
The engine runs an inverse transform of Nu/2 points on it (1024 in 2K, 4096
in 8K) in the clock after a symbol transform ends, and the result is read
back during that symbol's carrier pass (section 6).

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ==============  ===  =================  ==========================================================
   Port            Dir  Type               Function and timing
   ==============  ===  =================  ==========================================================
   i_win_valid     in   logic              Window beat strobe, at most one per 32 clocks
   i_win           in   ``win_beat_t``     Time sample, ``first`` marks sample 0 of a window
   i_win_desc      in   ``desc_t``         Descriptor, valid with every beat, sampled on ``first``
   i_int_search    in   logic              Widens the pre-pass, sampled when the pre-pass starts
   o_pos_req       out  ``pos_rd_req_t``   Continual-pilot list read: mode of the symbol,
                                           ``LIST_CONTINUAL``, index
   i_pos_data      in   ``pos_rd_data_t``  Position of the index requested in the previous clock
   i_ir_req_valid  in   logic              Request beat strobe, at most one per 32 clocks
   i_ir_req        in   ``ir_req_beat_t``  Pilot-grid value ``data`` for address ``addr``
   i_ir_req_desc   in   ``desc_t``         Descriptor of the request, sampled on ``first``
   o_bin_valid     out  logic              Bin strobe
   o_bin           out  ``bin_beat_t``     Bin, pass, first, last and carrier index
   o_bin_desc      out  ``desc_t``         Descriptor of the symbol being read, valid with every bin
   o_ir_valid      out  logic              Tap strobe, every 2 clocks during a read-back
   o_ir            out  ``ir_beat_t``      Tap ``tap`` of the profile, ``first`` on 0, ``last`` on N − 1
   o_ir_desc       out  ``desc_t``         Descriptor of the request, valid with every tap
   o_status        out  ``fft_status_t``   ``overrun_count`` and ``ir_drop_count``
   ==============  ===  =================  ==========================================================

A window is Nu beats (2048 or 8192, from ``i_win_desc.mode`` on the first
beat). The beat with ``first`` set always starts a new window at sample 0 and
discards a window in progress. Beats that arrive while no window is open are
ignored. The window is complete with its Nu-th beat.

``o_pos_req`` is driven in every clock. During the pre-pass the index steps
from 0 to 44 (2K) or 176 (8K), and each index is held for at least two clocks.
The position must appear on ``i_pos_data`` in the clock after the request.

3. Numeric formats and fixed scale
==================================

Samples and bins are ``cplx_t`` with 16-bit two's complement components.
For a window x of Nu samples the bins are

   X(b) = sat(round(DFT(x)(b) · 2^-S)),  DFT(x)(b) = Σ x(n)·exp(−j2πnb/Nu)

with the shift S and the saturation limit in the table below. Saturation
applies to each component.

.. table:: Output scale

   ====  =====  =====  ================  ===========================
   Mode  Nu     S      Saturation        Time-domain RMS for cell 4096
   ====  =====  =====  ================  ===========================
   2K    2048   5      ±32767            2,747
   8K    8192   6      ±32767            2,747
   ====  =====  =====  ================  ===========================

A carrier of value c in the transmitted spectrum appears as 4096·c when the
time samples have the complex RMS 4096·2^S·√(Σ|c_k|²)/Nu, where the sum runs
over the K carriers. For a fully loaded symbol with pilots boosted to 4/3,
Σ|c_k|² is about 1,842 (2K) and 7,362 (8K), which gives the RMS of the table
for both modes. A unit-power data cell then has RMS 4096 (``CELL_UNIT``). The
front end must hold its in-band level there, which is ``bb_target`` = 343
(0x157) in its steps of 8 LSB.

The formula above is the reference. The implementation differs from it by
rounding noise only. On fully loaded symbols the error is at least 60 dB below
the bin power (section 10).

4. Transform
============

4.1 Buffer layout
-----------------

Each buffer is four banks of ``cdm_ram_sp``, 2048 words of 32 bits (real part
in bits 31:16). Sample n of the window is stored at position p = n. Position
p sits in bank (p[1:0] + p[3:2] + p[5:4] + p[7:6] + p[9:8] + p[11:10] + p[12])
modulo 4, at word p >> 2. A 2K symbol uses words 0 to 511 of each bank.

Stage 0 (radix-2) works on groups {a, a+2, a+Nu/2, a+Nu/2+2} with a[1] = 0.
Stage s ≥ 1 (radix-4) works on the four positions that differ only in the
digit p[L−2s : L−1−2s], with L = log2(Nu). The four words of every group lie
in four different banks, so each group is one read clock and one write clock.

4.2 Twiddles
------------

Each stage multiplies its input words by the twiddles of the stage before it,
so each multiply is 16 x 16 bits. Each product is cut to three fraction bits
towards minus infinity. The real part of the rotated word is the sum of two
cut products with a carry in of one, and the imaginary part their
difference, so both are free of bias without a rounding constant. The
butterfly sums keep the three fraction bits until the block shift. Twiddles
are 16-bit values of exp(−j2πe/8192) with 1.0 held at 32767, taken from an
eighth-wave table of 1,025 entries (``cdm_fft_twiddle_rom``, generated by
``rtl/fft/gen_twiddle.py``). Exponent 0 bypasses the multiply and keeps the
word exact.

The butterfly takes 9 clocks from its input to its output, which the
write-back delay of the engine assumes. Its stages are the input register,
the multiply, the rotation sum, the two adder levels, the rounding add of
the block shift, the shift and the saturation.

4.3 Block floating point
------------------------

The magnitude of every stored word is estimated as max(\|re\|, \|im\|) +
min(\|re\|, \|im\|)/2 and the largest estimate of each stage input is kept. A
radix-2 stage can at most double a magnitude and a radix-4 stage quadruple it.
The stage shift is the smallest s of 0 to 3 with M·g < 2^(15+s), where M is
that largest estimate and g is 2 (radix-2) or 4 (radix-4). The stage output
is rounded to 16 bits after a right shift of s and saturated to ±32767. The
bound leaves a few LSB open for the twiddle rounding, and an assertion checks
that saturation never trims more than 16 LSB. The block exponent E is the sum
of the stage shifts, at most 21.

4.4 Output order and scale
--------------------------

After the last stage, bin b sits at the digit-reversed position: p[L−1] =
b[0], then each following pair of position bits, from the top, holds the next
pair of bin bits from the bottom. The read-out scales the stored word by
2^(E−S): a right shift by S − E rounded half up, or a left shift by E − S, and
saturates to ±32767.

5. Read-out
===========

The read-out starts when the transform ends.

5.1 Pilot pre-pass
------------------

The pre-pass emits one bin per continual pilot p, in list order, with
``pass`` = ``PASS_PILOT`` and ``carrier`` = p. While ``i_int_search`` is
high it emits, for each pilot, the 17 carriers p−8 to p+8 in ascending order.
Every bin is emitted 2 clocks after the previous one. A carrier index c,
inside or outside 0 to K−1, is taken from FFT bin (c − (K−1)/2) modulo Nu.
``first`` marks the first bin of the pass and ``last`` the final one.

5.2 Carrier pass
----------------

The carrier pass starts at least 2 clocks after the last pre-pass bin. It
emits carriers k = 0 to K−1 (K = 1705 or 6817) with ``pass`` =
``PASS_CARRIER``, exactly 32 clocks apart, carrier k from FFT bin
(k − (K−1)/2) modulo Nu, which is bin (k − 852) mod 2048 in 2K and
(k − 3408) mod 8192 in 8K. ``first`` marks k = 0 and ``last`` k = K−1.

6. Impulse-response path
========================

6.1 Request
-----------

A request is the pilot-grid values of one symbol, value a at address a, from
address 0 (``first``) to M (``last``), where M is 568 in 2K and 2272 in 8K.
Each value is stored conjugated at position a of the impulse-response memory,
so the forward engine computes the conjugate of the inverse transform, and
the read-back conjugates it again. Positions M + 1 to N − 1 hold zero. The
memory is cleared after reset and flush, and every read-back writes zero
behind each tap it reads, so the next request finds its padding cleared.

A first beat is accepted only while the memory is free, that is neither
being cleared, waiting for, in, nor read back from its transform, and the
beats after it only while that request fills. A request whose first beat
finds the memory busy is dropped whole, and that first beat adds one to
``o_status.ir_drop_count``. The estimator writes a request on every second
symbol, so no request is dropped in normal operation.

6.2 Inverse transform
---------------------

A complete request is transformed in the clock after the next symbol
transform ends. The engine runs the stages of section 4 without the radix-2
stage, over the positions below Nu/2, which form a DFT of N = Nu/2 points of
their own. Its block exponent works as in section 4.3, the first stage scaled
as a radix-4 stage. Five stages of 256 groups (2K) or six of 1024 groups
(8K) at 2 clocks per group, each with its drain, take 2,631 and 12,373 clocks.
While the transform runs, the symbol buffers serve the read-out, so the
pre-pass and carrier pass are not affected.

6.3 Read-back and fixed scale
-----------------------------

The read-back starts when the inverse transform ends. Taps t = 0 to N − 1
leave in order, one every 2 clocks. Tap t is read in one clock and its word
written to zero in the next. For request values G(a) the taps are

   h(t) = sat(round(2^-S · Σ G(a)·exp(+j2πat/N)))

with S = 7 in 2K and S = 9 in 8K, saturated to ±32767 on each component. A
flat unit channel (every G at 4096) reads about 18,200 on tap 0 in both modes,
which leaves 5 dB of headroom over a unit path. Tap t lies at a delay of
t·Nu/(3N) = 2t/3 samples. ``o_ir_desc`` is the request's descriptor,
held until the next request is read back.

6.4 Schedule
------------

The schedule below holds at guard 1/32 with one window sample per 32 clocks
(the tightest window rate) and a plain pre-pass. Clocks count from the last
beat of window s + 1, where the estimator wrote its request during the
carrier pass of symbol s.

.. table:: Impulse-response schedule, clocks after the last window beat

   ===============================================  ========  ========
   Event                                            2K        8K
   ===============================================  ========  ========
   Symbol transform ends, inverse transform starts  6,230     28,772
   First pre-pass bin                               6,237     28,779
   First carrier                                    6,327     29,133
   Inverse transform ends                           8,861     41,145
   Read-back, first tap                             8,866     41,150
   Read-back ends                                   10,914    49,342
   Carrier pass ends                                60,855    247,245
   Next window complete (32 clocks per sample)      67,584    270,336
   Next window complete (8 MHz, 36 clocks)          76,032    304,128
   ===============================================  ========  ========

The inverse transform never delays a symbol transform, because the next
symbol transform can start only once the carrier pass of this symbol has
ended, and the inverse transform and its read-back end long before that. The
widened pre-pass moves the first carrier to 7,756 (2K) and 34,784 (8K), still
ahead of the read-back. The read-back falls in the carrier pass of symbol
s + 1, in which the estimator writes no request, and ends before the
estimator receives the first carrier of symbol s + 2. The estimator's request
ends a few clocks after the last carrier of symbol s and therefore at least
6,700 clocks (2K) and 23,000 clocks (8K) before window s + 1 completes.

6.5 Memory ownership
--------------------

The memory has one owner at a time: the clear after reset, the request, the
engine during the inverse transform, or the read-back. The assertions below
check that it is never written while transformed or read, and that the
beats of a dropped request are not taken.

.. table:: Impulse-response assertions

   ======================  =================================================================
   Assertion               Condition
   ======================  =================================================================
   a_drop_whole            A beat after the first arrives outside the fill of its request,
                           and its first beat was not dropped
   a_no_write_in_use       A request word is written while the memory is transformed or read
   a_request_in_range      A request does not start at address 0
   a_request_addr          A request address at or above N
   a_symbol_first          A window completes while the engine is busy
   ======================  =================================================================

7. Symbol flow and overrun
==========================

A buffer is handed to the transform when its window completes and the other
buffer is free. A buffer is free once its last carrier has been emitted.
When a window completes while the other buffer is still transformed or read,
the new symbol is dropped. ``overrun_count`` then increments, the same buffer
fills with the next window, and the next symbol that is emitted carries
``seq_break``.

``o_bin_desc`` is the descriptor captured on the window's first beat, with
``seq_break`` set when any of these holds:

- ``seq_break`` was set on the input descriptor,
- a symbol was dropped since the last emitted symbol,
- ``seq`` is not one more than the ``seq`` of the last emitted symbol,
- the symbol is the first after reset or flush.

``o_bin_desc`` changes only when a buffer is handed over, which is never
during a read-out.

8. Reset, flush and status
==========================

``i_rst_n`` low and ``i_flush`` high have the same effect. Both abandon the
window in progress, the transform and the read-out, clear ``overrun_count``
and set the break flag for the next symbol. The buffer contents are left
alone but are never read before they are written again. The unit accepts a
first beat in the clock after reset or flush ends.

Both also abandon a request, an inverse transform or a read-back, and clear
the impulse-response memory, which takes 1,024 clocks. A request that starts
during the clear is dropped and counted.

``o_status.overrun_count`` counts dropped symbols since reset or flush, wraps
at 2^32, and is read by the control unit as ``FFT_OVERRUN``.
``o_status.ir_drop_count`` counts dropped impulse-response requests in the
same way and is read as ``IR_DROPS``. The unit reads no
register field.

9. Memories
===========

The memories are listed below.

.. table:: Memories

   ===================  ===================  ==============  ================================
   Memory               Size                 Wrapper         Use
   ===================  ===================  ==============  ================================
   Symbol buffer 0, 1   4 x 2048 x 32 each   ``cdm_ram_sp``  Window fill, transform, read-out
   Impulse response     4 x 1024 x 32        ``cdm_ram_sp``  Request, inverse transform, read-back
   Twiddle table        1025 x 32            constant table  cos and sin, first octant
   ===================  ===================  ==============  ================================

10. Measured results
====================

The test ``fft_symbols`` drives 2K and 8K windows of random 64-QAM on all K
carriers with boosted pilots, made by the inverse transform at the level of
section 3 and rounded to 16 bits. Windows follow back to back at one sample
per 32 clocks with a guard of 1/32. It also drives a tone that grows by the
full factor in every stage, full-scale uniform noise, 2K windows at twice the
allowed rate, flushes at rest and in mid-transform, a reset in mid carrier
pass, and a gap in ``seq``. The first window after each flush or reset starts
in the first clock after it.
Expected bins come from numpy. Clock counts are taken from the last window
beat. The results are below.

.. table:: Results of fft_symbols

   =============================================  ===========  ==========  ===========
   Figure                                         2K           8K          Limit
   =============================================  ===========  ==========  ===========
   SQNR, fully loaded symbols, worst              71.3 dB      70.6 dB     ≥ 60 dB
   SQNR, tone peaking at 30000                    67.0 dB      62.4 dB     ≥ 60 dB
   SQNR, full-scale noise (bins saturate)         ·            69.7 dB     ≥ 60 dB
   Last window beat to first pre-pass bin         6,238        28,780      8,000 / 30,000
   Pre-pass length                                90           354         500 / 1,500
   Pre-pass length, widened                       1,530        6,018       1,600 / 6,100
   Last window beat to first carrier              6,328        29,134      ·
   Last window beat to first carrier, widened     7,768        34,798      ·
   Drops at twice the window rate                 2 of 5       ·           2 of 5
   =============================================  ===========  ==========  ===========

The pre-pass length runs from its first bin to 2 clocks after its last. Bin
order, first and last flags, the 32-clock carrier slot, the descriptor and
``seq_break`` of every symbol, and ``overrun_count`` before and after each
flush are checked by the testbench. The test passes in the simulator and in
Verilator.

The test ``fft_ir`` runs the unit with the channel estimator on its
impulse-response port, in 2K and then 8K at guard 1/32, with 16 windows at
one sample per 32 clocks. The carrier pass feeds the estimator directly. The
symbols carry random 64-QAM through two paths 6 dB apart, 0.9 of the guard
apart. The testbench records every carrier, request beat and tap. The check
recomputes each request from the recorded carriers with a floating-point
time interpolation, compares the read-back with numpy's inverse FFT of that
grid at the scale of section 6.3, and takes the schedule from the log. The
assertions of section 6.5 are active, and the testbench also fails on a
request beat during a transform or read-back, on a tap outside a carrier
pass and on taps not 2 clocks apart.

.. table:: Results of fft_ir

   ===============================================  ===========  ==========  ===========
   Figure                                           2K           8K          Limit
   ===============================================  ===========  ==========  ===========
   Requests and read-backs                          3            3           ≥ 3
   SQNR of the read-back, worst                     63.9 dB      57.9 dB     ≥ 50 dB
   Request against the model, worst                 0.94 LSB     0.94 LSB    1 LSB
   Last window beat to first pre-pass bin, every    6,225        28,765      equal
   symbol with and without an inverse transform
   ===============================================  ===========  ==========  ===========

The SQNR is held to 50 dB rather than the 60 dB of the symbol transform. The
profile serves the extent measurement, whose lowest level is 1/256 of the
peak tap power, and the rounding of N taps to integers at the scale of
section 6.3 alone limits it to about 59 dB in 8K.
