==========================================
Reciprocal (cdm_recip)
==========================================

1. Design
=========

``cdm_recip`` returns 1/x for a 32-bit unsigned x as a 16-bit mantissa and a
shift, one result per clock, with no divider. The input is normalized by its
leading zeros to f in [0.5, 1), rounded to 16 bits. The six bits below the
leading one select a seed for g = 1/(2f) from a 64-entry constant table
(the middle of each interval), and two Newton-Raphson steps
g' = g·(2 − 2fg) refine it. Every register stage holds one operation. A step
takes five: the product fg, the error term 2 − 2fg, the product with g, its
rounding and its saturation. The rounding of fg is folded into the constant
of the error term, so it needs no stage of its own. The rounding of f and its
saturation take one stage each.

The latency is exported as ``RECIP_LATENCY`` in ``cdm_recip_pkg``, together
with the widths of the value, the mantissa and the shift.

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.
``USER_W`` (default 1) sets the width of a sideband that travels with the
value.

.. table:: Ports

   =========  ===  ==========  =========================================================
   Port       Dir  Width       Function
   =========  ===  ==========  =========================================================
   i_valid    in   1           Value strobe, any rate up to one per clock
   i_value    in   32          x, unsigned
   i_user     in   USER_W      Sideband
   o_valid    out  1           Result strobe, ``RECIP_LATENCY`` (15) clocks after i_valid
   o_mant     out  16          m, with 2^15 ≤ m ≤ 2^16 − 1
   o_shift    out  6           e, from 16 to 47
   o_user     out  USER_W      Sideband of the same value
   =========  ===  ==========  =========================================================

3. Result
=========

The result is 1/x ≈ m·2^-e with e = 47 − lz(x), where lz is the number of
leading zeros in 32 bits. The relative error \|m·2^-e·x − 1\| is below 2^-14
for every x from 1 to 2^32 − 1. Where 1/(2f) would be exactly 1 (x a power of
two) the mantissa is held at 2^16 − 1. An input of zero is taken as one and
gives m = 2^16 − 1, e = 16. A flush clears the valid pipeline, so a value in
flight is lost.

4. Measured results
===================

``recip`` drives 20,000 values at one per clock: every power of two and its
neighbours, the ends of the range and log-uniform values, and compares with
numpy. It also checks the latency of every result against 15 clocks, the
value of ``RECIP_LATENCY``, and the sideband.

.. table:: Results

   ====================  ============  ============
   Figure                Measured      Limit
   ====================  ============  ============
   Worst relative error  3.4·10^-5     6.1·10^-5
   RMS relative error    1.1·10^-5     --
   Latency               15 clocks     15 clocks
   ====================  ============  ============

``make synth SYN_TOP=cdm_recip`` (synthesis alone, slow corner, no layout)
gave the figures below for the unit by itself.

.. table:: Synthesis

   ====================  ============
   Figure                Measured
   ====================  ============
   Worst setup slack     +716 ps
   Registers             530
   Area                  456 um2
   ====================  ============
