==========================================
CORDIC (cdm_cordic)
==========================================

1. Design
=========

``cdm_cordic`` is a fully pipelined CORDIC shared by acquisition and
tracking. Every beat chooses its own mode. In rotate mode the input vector is
turned by the input angle. In vector mode the unit returns the magnitude and
the angle of the input vector. One beat is accepted in every clock, and a
user tag travels with it.

Both modes first fold the input into the right half plane (vector mode when
x is negative, rotate mode when the angle is more than a quarter turn from
zero), moving a half turn into the angle. ``ITER`` micro-rotations follow, one
per pipeline stage. The CORDIC gain is then removed by a shift-and-add
constant, 1/K = 2^-1 + 2^-3 − 2^-6 − 2^-9 − 2^-13 − 2^-14 + 2^-16 − 2^-20,
which is within 2·10^-7 of the gain of 16 or more iterations. The
compensation takes three adder stages, so no stage holds a multiplier. The
arctangent table holds round(2^32·atan(2^-i)/2π) for i = 0 to 23 and is
rounded to the internal angle width.

The file list ``rtl/common/cordic.f`` holds the unit. A time-shared iterative
variant is not provided.

2. Parameters
=============

The parameters are listed below.

.. table:: Parameters

   ========  =========  ==============================================================
   Name      Default    Meaning
   ========  =========  ==============================================================
   DATA_W    16         Width of ``i_x`` and ``i_y``, two's complement
   ANGLE_W   16         Width of the angles, 2^-ANGLE_W turn per LSB, 8 to 28
   ITER      16         Micro-rotations, 16 to 24, at least DATA_W for full accuracy
   TAG_W     1          Width of the tag
   OUT_W     DATA_W+1   Width of ``o_x`` and ``o_y``, at least DATA_W+1
   ========  =========  ==============================================================

3. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ========  ===  ====================  ===================================================
   Port      Dir  Type                  Function and timing
   ========  ===  ====================  ===================================================
   i_valid   in   logic                 Beat strobe, any clock
   i_vector  in   logic                 1 vector mode, 0 rotate mode, per beat
   i_x       in   signed [DATA_W-1:0]   Real part
   i_y       in   signed [DATA_W-1:0]   Imaginary part
   i_angle   in   signed [ANGLE_W-1:0]  Rotation angle, used in rotate mode
   i_tag     in   [TAG_W-1:0]           Returned unchanged with the result
   o_valid   out  logic                 Result strobe, ITER+5 clocks after ``i_valid``
   o_x       out  signed [OUT_W-1:0]    Rotated real part, or the magnitude
   o_y       out  signed [OUT_W-1:0]    Rotated imaginary part, or the residue near zero
   o_angle   out  signed [ANGLE_W-1:0]  Angle of the input vector, or the residual angle
   o_tag     out  [TAG_W-1:0]           Tag of the beat
   ========  ===  ====================  ===================================================

Reset and flush clear the valid pipeline, so no result appears from a beat
taken before them. Data and tag registers are not reset.

4. Numeric formats
==================

Angles are signed fractions of a turn, 2^-ANGLE_W turn per LSB, covering
−1/2 to just under +1/2 turn. In rotate mode the result is
(x + jy)·exp(j·2π·angle), rounded to nearest. In vector mode ``o_x`` is the
magnitude of x + jy and ``o_angle`` is atan2(y, x)/2π, both rounded to
nearest. An angle of a half turn can read as −1/2 or as just under +1/2. A
full-scale input rotated by 45° reaches √2 of full scale, which ``OUT_W``
holds. Internally x and y carry 2 growth bits and 4 fraction bits, and the
angle carries max(DATA_W, ANGLE_W) + 4 bits.

5. Users
========

The instances in the design are listed below.

.. table:: Instances

   ===========================  ======  =======  ====  =====================================
   Instance                     DATA_W  ANGLE_W  ITER  Use
   ===========================  ======  =======  ====  =====================================
   ``cdm_acq.u_vector``         20      16       20    Metric magnitude, offset angle
   ``cdm_acq_int.u_magnitude``  20      16       16    Sub-band magnitudes
   ``cdm_trk_rot.u_rotator``    16      16       16    Pilot and carrier rotation, pilot sum
   ===========================  ======  =======  ====  =====================================

6. Measured results
===================

The test ``cordic`` drives 4000 random beats at full throughput into a 16-bit
instance (ITER 16) and a 20-bit instance (ITER 20), half in each mode, with
inputs uniform over the disc of full-scale radius and the axes and corners
added. Expected values come from numpy. Angle errors are taken on vectors of
at least 1/8 of full scale, where the angle is not limited by the input grid.
The results are below.

.. table:: Results of cordic

   ===========================================  ===========  ===========  ========
   Figure                                       16-bit       20-bit       Limit
   ===========================================  ===========  ===========  ========
   Vector mode, angle error, worst              0.88 LSB     0.52 LSB     1.5 LSB
   Vector mode, angle error, RMS                0.35 LSB     0.29 LSB     ·
   Vector mode, magnitude error, worst          0.83 LSB     0.93 LSB     1.5 LSB
   Rotate mode, vector error, worst             1.82 LSB     1.80 LSB     2.5 LSB
   Rotate mode, RMS error below full scale      −94.7 dB     −118.4 dB    ·
   ===========================================  ===========  ===========  ========

The testbench checks every beat against its own floating-point result, and
the check script repeats the comparison against numpy. The test passes in the
simulator and in Verilator.
