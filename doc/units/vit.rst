==========================================
Viterbi decoder (cdm_vit)
==========================================

1. Design
=========

``cdm_vit`` decodes the rate 1/2 mother code of constraint length 7
(generators 171 and 133 octal, X from 171) with soft decisions. It takes one
depunctured pair per trellis step and spends 4 clocks on each step. The
decoder has three parts:

.. table:: Datapath

   ========================  =========================================================
   Module                    Function
   ========================  =========================================================
   ``cdm_vit_acs``           64 path metrics, 8 butterflies per clock, 4 clocks a step
   ``cdm_vit_traceback``     Sliding traceback over the survivor RAM, bit output
   ``cdm_vit_reencode``      Re-encoder and channel bit error count
   ========================  =========================================================

A state holds the last six input bits with the newest in bit 5. From state s
the input u leads to state {u, s[5:1]} and sends X and Y as the parities of
{u, s} masked with 171 and 133. Destination d is reached from the states
(d[4:0], 0) and (d[4:0], 1). The constants are in ``cdm_vit_pkg``.

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   =================  ===  ================  ==================================================
   Port               Dir  Type              Function and timing
   =================  ===  ================  ==================================================
   i_pair_valid       in   logic             A pair is offered, held until taken
   o_pair_ready       out  logic             High when idle and in the last clock of a step
   i_pair             in   ``pair_beat_t``   Soft X and Y, erase flags, ``restart``
   i_ber_window_log2  in   [4:0]             BER window of 2^n compared bits
   o_bit_valid        out  logic             Decoded bit strobe, at least 4 clocks apart
   o_bit              out  ``bit_beat_t``    Decoded bit, ``restart`` on the first of a run,
                                              ``near_erase`` next to erased pairs
   o_status           out  ``vit_status_t``  BER window result, ``ber_done``, running totals
   =================  ===  ================  ==================================================

With pairs always offered, one pair is taken every 4 clocks indefinitely.
``i_ber_window_log2`` is the register field ``ber_window_log2`` and is
followed from the next clock. No other register field is used.

3. Path metrics
===============

The branch metric is the correlation of the received soft values with the
branch's code bits, +s for a code bit one and −s for a code bit zero, and an
erased value counts as zero. It lies in −30 to +30 and is computed when the
pair is taken. The path metrics are 12-bit modulo numbers that are never
normalized. Their spread stays below 360, so the sign of a 12-bit difference
orders any two candidates. A candidate from the odd predecessor wins only if
it is strictly larger.

Each clock of a step runs 8 butterflies: butterfly j reads the metrics of
states 2j and 2j+1 and writes states j and j+32. The add and the
compare-select are separate register stages. Two banks of 64 metrics
alternate between steps, so a step never reads a metric written by itself.

4. Survivor memory and traceback
================================

The 64 decisions of a step form one word of the survivor RAM (512 x 64).
Once a run holds 248 steps, and then after every further 64 steps, a trace
starts from state 0 at the newest step and reads one word per clock back
over 248 steps. The first 184 steps merge the paths and the last 64 give the
decoded bits of the oldest steps of the window. A trace takes 249 clocks,
less than the 256 clocks of 64 steps. The bits go to one of two 64-bit
buffers and leave in order, one every 4 clocks.

With a merge depth of 184 a trace from a fixed state decodes as well as a
maximum-likelihood decoder of the whole run at every rate (section 8).

5. Restart and flush
====================

A pair with ``restart`` sets all path metrics to zero for its step and starts
a new run. The first decoded bit of the new run carries ``restart``. Steps of
the old run that no trace has decoded yet (up to 247) are dropped, because a
restart follows a sequence break and the outer decoder restarts on it. A
trace already under way and the bits in the output buffers still leave.
Decoding starts again 248 steps into the new run.

A flush clears every state. The first run after reset or flush starts with
its first pair and carries ``restart`` on its first bit whether or not the
pair had it.

A pair with both ``erase_x`` and ``erase_y`` set carries no information,
and the symbol demapper gives such pairs for an erased readout. The decoder notes the first step of
each run of such pairs and the first clean step after it. A decoded bit
carries ``near_erase`` from 64 steps (``ERASE_MARGIN``) before the first
erased step through 64 steps after the first clean step, because a trace
through an erased run can also misplace those bits. Only one run start is held at a time, so a second run that
starts before the output reaches the first is merged with it, with the gap
between them marked too. A restart clears the marks of the old run.
Punctured bits set only one of the two flags and never start a run.
The test ``vit_stream`` checks the flag on every bit of a noiseless rate 2/3
run with 414 erased steps.

6. Re-encoder
=============

The re-encoder encodes the decoded bits and compares the code bits with the
hard decisions of the received soft values that were not erased. A soft
value above zero reads as one and zero or below as zero. The first six bits
of a run are encoded but not compared, because they depend on bits before
the run. X is compared before Y, and after exactly 2^n compared bits
``ber_errors`` and ``ber_bits`` are latched and ``ber_done`` is high for one
clock. The counters then restart from zero. Beside the window, ``total_errors``
and ``total_bits`` count every comparison since the last reset or flush and
wrap from 0xFFFFFFFF to 0. The statistics window of the control unit takes
their growth between its own window ends. The received decisions wait in a
512-entry store, and an assertion reports a read of an entry older than 504
steps.

7. Latency and memories
=======================

At 4 clocks per pair every decoded bit leaves 1,246 clocks after its pair was
taken.

.. table:: Memories

   ===================  ===========  ============  ===============================
   Memory               Size         Wrapper       Use
   ===================  ===========  ============  ===============================
   Survivor RAM         512 x 64     cdm_ram_1r1w  Decisions of one step per word
   Received decisions   512 x 4      cdm_ram_1r1w  Hard X and Y, erase flags
   Path metrics         2 x 64 x 12  Flops         Two banks
   Output buffers       2 x 64       Flops         Decoded bits of one trace each
   ===================  ===========  ============  ===============================

The survivor RAM is 512 deep because a trace reads 248 steps while up to 63
new steps are written.

8. Measured results
===================

The results below come from the unit tests with seed 1. ``vit_stream``
offers a pair on every clock. Its noisy segments of 12,000 steps are decoded
by the hardware and by two whole-run maximum-likelihood decoders, one written
for the test and the team model, and errors are counted over the same bits.

.. table:: Measured results

   ================================  ============  =========================================
   Figure                            Test          Result
   ================================  ============  =========================================
   Clocks per pair, 71,000 pairs     vit_stream    4.000, no irregular gap
   Noiseless, every rate             vit_stream    0 errors in 11,264 bits
   Noisy 1/2, 2/3, 3/4, 5/6, 7/8     vit_stream    178, 27, 108, 27, 55 errors in 11,776
                                                   bits each, both references 178, 27,
                                                   108, 27, 66
   Re-encoder windows of 1024 bits   vit_stream    98 windows equal to the re-encoded
                                                   output, 4,894 against 4,900 channel
                                                   errors
   Restart flags and run lengths     vit_stream    11 runs, all as described in section 5
   First bit after the first pair    vit_stream    1,246 clocks
   64-QAM rate 7/8 from ``cdm_sdm``  vit_chain     23,616 bits, no error
   ================================  ============  =========================================
