==========================================
TPS Decoder and Frame Sync (cdm_tps)
==========================================

1. Design
=========

``cdm_tps`` decodes the TPS carriers of every symbol differentially, finds
the frame and superframe from the decided bits and latches the 67 bits of
each frame for firmware, which runs the parity check. It also tells the
equalizer which symbol of the frame a given symbol is, so that the equalizer
can stamp ``sym_idx`` modulo 68 on the data cells. The RTL holds no TPS
layout. The sync word, the confirm and miss counts and the position of the
frame number come from registers.

The unit contains the following modules.

.. table:: Modules

   ====================  ==============================================================
   Module                Function
   ====================  ==============================================================
   ``cdm_tps_diff``      Previous symbol's cells, products, sum over the TPS carriers,
                         symbol close
   ``cdm_tps_frame``     Frame index, frame sync, bit latch, superframe sync, status
   ``cdm_tps_pkg``       Widths and the per-symbol result type
   ====================  ==============================================================

2. Ports
========

Every port is synchronous to ``i_clk``. The TPS cell stream has no
backpressure and carries at most one cell every 32 clocks.

.. table:: Ports

   =====================  ===  ================  ====================================================
   Port                   Dir  Type or width     Function
   =====================  ===  ================  ====================================================
   i_clk                  in   1                 Clock, 2304/7 MHz
   i_rst_n                in   1                 Synchronous active-low reset
   i_flush                in   1                 Synchronous flush, one or more clocks
   i_tps_valid            in   1                 TPS cell strobe, at least 32 clocks apart
   i_tps                  in   ``tps_beat_t``    Received cell y, ``first`` and ``last`` of the
                                                 symbol, cells in ascending carrier order
   i_tps_desc             in   ``desc_t``        Descriptor, read on the ``first`` beat
   i_tps_sync_word        in   16                ``TPS_SYNC.tps_sync_word``
   i_tps_confirm          in   4                 ``TPS_CFG.frame_confirm``, 0 acts as 1
   i_tps_miss             in   4                 ``TPS_CFG.frame_miss``, 0 acts as 1
   i_tps_frame_num_pos    in   7                 ``TPS_CFG.frame_num_pos``, 1 to 66
   i_phase_run            in   4                 ``CHEST_CFG.phase_run``, 0 acts as 1
   o_frame_ref            out  ``frame_ref_t``   Frame reference, held
   o_status               out  ``tps_status_t``  Sync flags, latched bits and counters
   =====================  ===  ================  ====================================================

From the descriptor the unit reads ``mode``, ``seq``, ``seq_break``,
``pilot_phase_ok`` and ``sym_idx`` bits 1:0, which on this stream come from
the scattered-pilot phase.

3. Differential decision
========================

A symbol carries 17 TPS cells in 2K and 68 in 8K. Its decision compares each
cell Y_s(k) with the cell Y_s−1(k) of the same carrier in the previous
symbol and sums over the TPS carriers:

   D_s = Σ_k Re{Y_s(k)·conj(Y_s−1(k))} = Σ_k (Re Y_s·Re Y_s−1 + Im Y_s·Im Y_s−1)

The decided bit is 1 when D_s is negative and 0 otherwise, so a carrier that
keeps its phase sends 0. The unit uses no channel estimate. Each of the two
products is shifted right by 8 bits (arithmetic, rounding toward minus
infinity) before the pair is added, and the sum runs in 32 bits, which holds
68 full-scale terms.

The previous symbol's cells are kept in a 68 x 32-bit shift register of
flops. Every cell of a symbol shifts in, and the cell one symbol back is read
at depth 17 or 68 by the mode. Each cell passes four register stages
(input, products, pair sum, accumulator), and the symbol closes one clock
after its ``last`` cell leaves the accumulator.

A symbol is whole when it has exactly 17 (2K) or 68 (8K) cells from
``first`` to ``last``. Cells after ``last`` and before the next ``first`` are
dropped. A symbol cut short by the next ``first`` never closes. A symbol is
decided only if all of the following hold:

* it is whole and the previous closed symbol was whole, in the same mode,
* its ``seq_break`` is clear,
* its ``seq`` is one more, modulo 256, than that of the previous closed
  symbol.

Otherwise it has no decision and serves only as the reference for the next
symbol. The first symbol after a reset or flush is never decided.

4. Frame
========

4.1 Bits and sync word
----------------------

Frame symbol 0 carries only the phase reference s0. Symbol l of the frame,
for l from 1 to 67, carries s_l, which is its decision against symbol l − 1.
The decision of symbol 0 against symbol 67 of the previous frame is not a
TPS bit and is never latched.

The unit shifts the decision of every closed symbol into a 67-bit register
and counts consecutive decided symbols (saturating at 67). A symbol without a
decision shifts in 0 and clears the count. The sync word is s1 to s16 with
s1 as its most significant bit, so ``TPS_SYNC`` bit 15 is compared with s1
and bit 0 with s16. The 16 bits match when they equal ``i_tps_sync_word`` or
its inverse and the count is at least 16.

4.2 Frame sync
--------------

Frame sync has three states.

.. table:: Frame sync states

   =======  ============================================================================
   State    Behavior
   =======  ============================================================================
   HUNT     Every closed symbol is tested. A match makes that symbol frame symbol 16.
            With ``i_tps_confirm`` of 1 the state goes to HELD, otherwise to CHECK
            with one match counted.
   CHECK    The frame index runs on. At symbol 16 with a count of at least 16, a match
            adds one, and the match that reaches ``i_tps_confirm`` goes to HELD. A
            mismatch returns to HUNT. With a count below 16 the check is skipped.
   HELD     ``frame_sync`` is high. At symbol 16 with a count of at least 16, a match
            clears the miss count and a mismatch adds one. The mismatch that reaches
            ``i_tps_miss`` returns to HUNT and ``frame_sync`` falls.
   =======  ============================================================================

``frame_sync`` therefore rises at frame symbol 16 of the ``i_tps_confirm``-th
consecutive frame whose sync bits match, and falls at frame symbol 16 of the
``i_tps_miss``-th consecutive frame whose sync bits do not. Both values of
the sync word match in every frame, so the unit locks whether the
transmitter alternates them or not.

The frame index advances at each closed symbol by the difference of ``seq``
from the previous closed symbol, modulo 256, then modulo 68. A lost symbol
or a sequence break therefore keeps the frame position as long as fewer than
256 symbols were lost, and the sync bits of a frame touched by the loss are
not checked. A reset or flush returns to HUNT.

4.3 Bit latch and frame number
------------------------------

At frame symbol 67 in HELD, with a count of 67, the 67 bits are latched into
``o_status.bits`` with s(i+1) in bit i, ``frame_pulse`` is high for one
clock and ``frame_count`` is incremented. Because the count must cover
symbols 1 to 67, a frame is latched only if every one of its 68 symbols was
whole and closed in sequence. The frame number is s(p) s(p+1) of the latched
bits, s(p) being the more significant bit, where p is
``i_tps_frame_num_pos``. A position outside 1 to 66 gives frame number 0.

``superframe_sync`` is set at a latch whose previous frame was also latched
and whose frame number is one more, modulo 4, than that frame's. It is
cleared at any other latch, at frame symbol 67 without a latch, at a symbol
without a decision and when frame sync is lost.

4.4 Frame reference and pilot phase
-----------------------------------

At every closed symbol ``o_frame_ref`` takes that symbol's ``seq`` and frame
index, with ``valid`` equal to ``frame_sync``. The reference therefore names a
symbol whose TPS cells the equalizer has already sent.

A closed symbol disagrees when frame sync is held, its ``pilot_phase_ok`` is
set and its frame index modulo 4 differs from ``sym_idx`` bits 1:0 of its
descriptor. ``phase_mismatch`` is updated at every closed symbol. It rises at
the symbol that completes a run of ``i_phase_run`` disagreeing closed symbols
in a row and stays high while the following symbols disagree. Any closed
symbol that does not disagree ends the run and clears the flag, and a reset
or flush clears both. The channel estimator counts its own disagreements by
the same rule (channel estimator datasheet, section 4.2), so a short run
reaches neither flag. The lock state machine reads the flag as
``TPS_STATUS.phase_mismatch``.

4.5 Timing
----------

The frame logic takes the closed symbol, reduces the index sum modulo 68 by
at most four subtractions, one per clock, and updates its state in the
clock after. The status and ``o_frame_ref`` change together, at most 12
clocks after the last cell of the symbol.

5. Status
=========

The status output carries the following fields. A reset or flush clears
every field.

.. table:: Status

   ================  ============================================================
   Field             Meaning
   ================  ============================================================
   frame_sync        State HELD
   superframe_sync   Frame numbers of the last two latched frames follow each other
   frame_number      Frame number of the last latched frame
   phase_mismatch    Frame index disagrees with the scattered-pilot phase on
                     ``i_phase_run`` closed symbols in a row
   frame_pulse       One clock per latched frame
   bits              s1 to s67 of the last latched frame, s1 in bit 0
   frame_count       Frames latched, 32 bits, wrapping
   ================  ============================================================

6. Assertions
=============

The RTL carries concurrent assertions for the cell spacing of 32 clocks, one
symbol close per symbol, no decision across a sequence break, a closed symbol
arriving only while the frame logic is idle, the frame index inside the frame
and a latch only in frame sync at symbol 67.

7. Verification
===============

``tps_frames`` writes TPS cell streams from a model of differential TPS
modulation of its own: random payload bits, the sync word and its inverse on
alternate frames, frame numbers 0 to 3 at the programmed position, a random
reference bit per carrier, a complex gain per carrier from 0.4 to 1.5 with a
random phase, a common phase drift of 0.04 rad per symbol and Gaussian noise
of 0.3 RMS per component against a unit cell. It runs three segments. A 2K
segment (sync confirm 2, miss 2, frame number at s23) ends with three frames
of a foreign sync word. A flush in the middle of its last symbol starts an 8K
segment (confirm 3, miss 3, frame number at s40), and a reset in the middle
of that segment's last symbol starts a short 2K segment (confirm 1, miss 1,
frame number at s60) whose first cell comes in the first clock after the
reset. Each segment loses one symbol, the next carrying ``seq_break``, the
first 2K segment has one symbol one cell short, and 34 symbols in a row carry
a wrong pilot phase. Every segment also carries runs of 1, 2, 3, 4, 5 and 7
symbols with a wrong pilot phase in one frame. The segments use
``i_phase_run`` 4, 2 and 1. The cells are 32 to 40 clocks apart.

The check compares every latched frame's 67 bits and frame number with the
transmitted ones, requires exactly the whole frames that end in frame sync to
be latched, checks ``superframe_sync`` and ``frame_count`` at each latch,
checks ``o_frame_ref`` and ``phase_mismatch`` after every symbol in frame
sync against the run rule of section 4.4, and requires every rise and fall of
``frame_sync`` within two frames of a model of the rules of section 4.

.. table:: Measured results

   ================  ===========================================  ==================================
   Test              Figure                                       Result (seed 1)
   ================  ===========================================  ==================================
   ``tps_frames``    Frames latched, bits and numbers equal to    10 of 10 (6 and 2 in 2K, 2 in 8K)
                     the transmitted ones
   ``tps_frames``    Frame sync rise and fall against the model   Same symbol, 4 edges of 4
   ``tps_frames``    Disagreeing symbols flagged, at the end of   76 of 76
                     a run or later in it
   ``tps_frames``    Disagreeing symbols held inside a run        24 of 24
   ================  ===========================================  ==================================
