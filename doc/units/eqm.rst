==========================================
Equalizer (cdm_eqm)
==========================================

1. Design
=========

``cdm_eqm`` equalizes the data cells with one complex tap per carrier and
attaches a channel state value to each. For every estimated cell it forms

   z = Y · conj(H) · (1/\|H\|^2)

with the reciprocal of ``cdm_recip``, in the unit of the architecture (a
transmitted point of unit power reads with RMS 4096). Data cells leave on the
equalized stream with z and the CSI. TPS cells leave unequalized on the TPS
stream. Pilot cells are dropped. The pipeline takes one cell per clock, so
the 32-clock carrier slot is never a limit.

Per-carrier and per-symbol MER, the noise variance estimate and the capture
buffer are not part of this release.

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ============  ===  ================  =========================================================
   Port          Dir  Type              Function and timing
   ============  ===  ================  =========================================================
   i_est_valid   in   logic             Estimate strobe, at least 32 clocks apart
   i_est         in   ``est_beat_t``    Cell with Y, H and type, in carrier order
   i_est_desc    in   ``desc_t``        Descriptor, valid with every beat
   o_eq_valid    out  logic             Equalized data cell strobe, at least 32 clocks apart
   o_eq          out  ``eq_beat_t``     z and CSI. ``first`` and ``last`` mark the first and last
                                        data cell of the symbol
   o_eq_desc     out  ``desc_t``        Descriptor of the cell's symbol, unchanged
   o_tps_valid   out  logic             TPS cell strobe, at least 32 clocks apart
   o_tps         out  ``tps_beat_t``    Y of a TPS cell as received, ``first`` and ``last`` over
                                        the TPS cells of the symbol
   o_tps_desc    out  ``desc_t``        Descriptor of the cell's symbol, unchanged
   ============  ===  ================  =========================================================

The carrier index of ``i_est`` is not used. Symbols with ``est_valid`` low are
equalized and passed like the others, and their descriptor says so. The unit
reads no register.

3. Equalizer arithmetic
=======================

H is shifted left by n bits (0 to 14) until the larger of \|Re H\| and \|Im H\|
reaches 2^14, which is exact and keeps \|Hn\|^2 in [2^28, 2^31]. The reciprocal
gives \|Hn\|^-2 ≈ m·2^-e. The factor W = round(conj(Hn)·(m/2)/2^15) fits 16
bits, and

   z = sat(round(Y·W·2^(28 + n − e))),

where the shift is to the right by 2 to 19 bits and sat limits each
component to ±32767. Every multiply is 16 x 16 bits. The relative error of W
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

Arithmetic takes 21 clocks. A data cell is then held until the next data
cell of its symbol reaches the same point, or the symbol's last cell does,
so that ``last`` can be set on the last data cell. When the last carrier of a
symbol is itself a data cell it leaves 32 clocks after the one before it. A
``first`` beat that finds a cell still held (the symbol before ended without
``last``) sends that cell out with ``last``. TPS cells go through the same
hold. Each output stream keeps at least 32 clocks between beats.

A flush clears the pipeline, the held cells and the running mean.

6. Measured results
===================

``eqm_arith`` feeds seven symbols (six 2K, one 8K, with a flush before the
fifth and a first symbol with ``est_valid`` low and H zero) of random
64-QAM cells through multipath channels scaled by 0.5 to 2, with zero, tiny
(\|H\| up to 28) and full-scale estimates mixed in, and compares with numpy on
the same integer Y and H. One symbol ends on a data cell and another on a TPS
cell.

.. table:: Results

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
