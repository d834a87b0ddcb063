=========================================
Outer Decoder (``cdm_outer``)
=========================================

1. Function
===========

The outer decoder turns the decoded bit stream of the Viterbi decoder into
188-byte transport packets on AXI4-Stream. A sync search finds the packet
boundary and the group of eight packets, the Forney deinterleaver
(I = 12, M = 17) restores codeword order, a three-stage RS(204,188) decoder
corrects up to 8 byte errors, the descrambler removes the energy dispersal,
and a packet FIFO of 16 packets absorbs backpressure of the sink.

The unit contains the following modules.

.. table:: Modules

   ========================  ==========================================================
   Module                    Function
   ========================  ==========================================================
   ``cdm_outer_sync``        Sync byte search on every bit position, byte alignment,
                             group counter
   ``cdm_outer_forney``      Convolutional deinterleaver, fill count, output start
   ``cdm_outer_rs_syn``      Syndromes and codeword store
   ``cdm_outer_rs_kes``      Inversionless Berlekamp-Massey key equation
   ``cdm_outer_rs_chien``    Chien search, Forney error values, corrected read-out
   ``cdm_outer_descr``       Descrambler, sync byte and transport error indicator
   ``cdm_outer_pfifo``       Whole-packet FIFO and AXI4-Stream output
   ``cdm_outer_pkg``         Constants, handoff types, GF(256) arithmetic
   ========================  ==========================================================

2. Ports
========

Every port is synchronous to ``i_clk``. The decoded bit stream has no
backpressure and carries at most one bit every 4 clocks.

.. table:: Ports

   ===================  =====  ==================  ===============================================
   Port                 Dir    Type or width       Description
   ===================  =====  ==================  ===============================================
   i_clk                in     1                   Clock, 2304/7 MHz
   i_rst_n              in     1                   Synchronous active-low reset
   i_flush              in     1                   Synchronous flush, one or more clocks
   i_bit_valid          in     1                   Decoded bit strobe, at least 4 clocks apart
   i_bit                in     ``bit_beat_t``      ``bit_value``, ``restart`` on the first bit
                                                   after a sequence break or a flush, and
                                                   ``near_erase`` next to erased pairs
                                                   (section 5)
   i_sync_confirm       in     4                   Sync bytes needed before lock (section 3)
   i_sync_other         in     4                   Confirmations of another phase that move sync
                                                   to it (section 3.3)
   i_sync_hold          in     8                   Packets with no sync byte that lose sync,
                                                   4 per LSB (section 3.3)
   i_ed_seed            in     15                  Descrambler seed, bit i loads stage i + 1
   o_ts_tvalid          out    1                   AXI4-Stream valid
   i_ts_tready          in     1                   AXI4-Stream ready
   o_ts_tdata           out    8                   Transport stream byte
   o_ts_tlast           out    1                   High on byte 188 of a packet
   o_ts_tuser           out    2                   Bit 0 on byte 1 of a packet, bit 1 packet
                                                   uncorrectable, constant over the packet
   o_status             out    ``outer_status_t``  Sync flag and counters (section 9)
   ===================  =====  ==================  ===============================================

3. Sync search
==============

3.1 Hunting memory
------------------

Every bit position of the 1632-bit packet period has one entry in a hunting
memory of 1632 x 9 bits. On each bit the last eight bits, MSB first, are
compared with 0x47 and 0xB8 and the entry of the current position is read and
written back. An entry holds the number of consecutive sync bytes at that
position (saturating at 15) and the state of a packet counter for that
position. A byte that is neither sync value clears the entry.

The search runs on every bit, whether sync is held or not. Its position
counter is set only by a restart, so the entries stay current across a gain
or a loss of sync. Entries are treated as empty during the first 1632 bits
after a restart, a flush or a reset, and a window is examined only once it
holds 8 bits of the new sequence.

The packet counter counts packets modulo 8 and holds two flags, phased and
confirmed. It is stepped on every sync byte of its position, in the hunting
entry and, while sync is held, in the kept counter at the kept position, by
the rules below.

.. table:: Packet counter step

   ==============================  ============================================================
   Byte and state before it        Next state
   ==============================  ============================================================
   Any byte but 0xB8, or any       Count advances by 1 if phased, flags unchanged
   byte while confirmed
   0xB8, not phased                Phased, count 0
   0xB8, phased, count 7           Confirmed, count 0
   0xB8, phased, other count       Phased again, count 0, not confirmed
   ==============================  ============================================================

The first 0xB8 therefore phases the counter, and a 0xB8 exactly eight packets
later confirms it. Count 0 marks packet 0 of a group. A confirmed counter
counts on every packet and is never corrected by a received byte, so a lost
0xB8 or a 0x47 corrupted into 0xB8 after confirmation has no effect. Before
confirmation a 0xB8 at any other count phases the counter again, so a single
0x47 corrupted into 0xB8 never reaches the output.

While sync is held, a 0xB8 at the kept position that is not the expected byte
(section 3.3) steps the hunting entry of that position as if its counter
were not confirmed. A group phase that has moved while the bit position was
kept is therefore phased and confirmed again in that entry.

3.2 Gaining sync
----------------

While sync is not held, sync is gained on the sync byte, of either value,
that brings the count of consecutive sync bytes at one position to
``i_sync_confirm`` or above (0 acts as 1). The position of that byte becomes
the kept position, the locking byte starts a packet, and the packet counter
of its entry becomes the kept counter. A bit on which sync is lost never
gains it.

3.3 Holding and losing sync
---------------------------

While sync is held, the byte phase, the kept counter and the deinterleaver
contents are kept, and every packet is passed on, correct or not, until sync
is lost or moved. At the kept position only the expected byte counts as a sync byte.
The expected byte is 0xB8 at a packet that the confirmed kept counter marks
as a group start (count 0 after the step) and 0x47 at every other packet.
While the kept counter is not yet confirmed, either sync value is expected.
A byte at the kept position that is not the expected byte is a miss. A random
byte equal to the other sync value is therefore a miss too.

Sync is lost in the cases below, with H = 4 · ``i_sync_hold`` (0 acts as 1).

.. table:: Loss of sync

   ====================================  ===============================================================
   Cause                                 Loss
   ====================================  ===============================================================
   H misses in a row at the kept         At the sync byte of the H-th miss, which is not passed on.
   position                              An expected byte clears the count of misses
   A bit with ``restart``                At once, a partly received codeword is discarded
   Flush or reset                        At once
   ====================================  ===============================================================

A confirmation of another phase is a sync byte, of either value, whose
hunting entry after the step has a run of at least ``i_sync_confirm`` (0 acts
as 1) and a confirmed packet counter, at a position other than the kept one,
or at the kept position with a count that differs from the kept counter's
after the step. Every such sync byte while sync is held counts once,
whatever its position. The count of confirmations and the count of misses
restart at zero when sync is gained or moved, and confirmations never clear
the count of misses.

The confirmation that brings the count to O = ``i_sync_other`` (0 acts as 1)
moves sync to the phase of its sync byte. That position becomes the kept
position and the packet counter of its entry becomes the kept counter. Sync
stays held, and the fill count, the deinterleaver contents and the output
go on, so neither ``sync`` nor ``delivering`` falls and the lock state
machine stays in LOCKED. At another position the confirming byte is passed
on as the first byte of a packet, which cuts short the packet in progress at
the old phase. The deinterleaver output codeword that this shortens is
discarded by the syndrome stage (section 4). At the kept position the sync
byte has already been passed on with the old counter, so only the counter is
replaced.

A bit with ``restart`` drops sync at once, restarts the search with that bit
at position 0 and discards a partly received codeword. Because the search
runs on while sync is held, the sync byte of another phase that follows a
loss gains sync at once when its entry already holds the required run.

3.4 Slip without a restart mark
-------------------------------

When the decoded stream loses or gains bits with no ``restart`` mark (for
instance a symbol missing from the ADC stream), the kept phase is dead and the
new phase is found by the search. Let packet 0 be the first packet of the new
phase whose sync byte arrives whole after the slip, let g (0 to 7) be the
index of the first group start among packets 0 to 7, and let C be
``i_sync_confirm`` (0 acts as 1). With every sync byte of the new phase
received without error from packet 0 on, the events fall at the following
packets of the new phase, each counted at its sync byte.

.. table:: Events after a slip

   ======================================  ===========================================================
   Event                                   Packet, at the latest
   ======================================  ===========================================================
   First confirmation of the new phase     k0 = max(g + 8, C − 1)
   Confirmation O, sync moved to the new   m = k0 + O − 1
   phase
   First codeword whose bytes all arrive   m, the codeword of the sync byte of the move
   at the new phase
   First byte of codeword m leaves the     At the sync byte of packet m + 11, plus the latency of
   decoder                                 section 8
   ======================================  ===========================================================

Over every group phase g the first correct codeword of the new phase is
therefore codeword n = max(15, C − 1) + O − 1 at the latest, and it leaves
the decoder once packet D = n + 11 has arrived. At the reset values (C = 3,
O = 3) n is 17 and D is 28 packets, about 1.4 symbols in 8K 64-QAM rate 7/8
(19.46 packets a symbol) and about 30 symbols in 2K QPSK rate 1/2 (0.93
packets a symbol). A stale entry at the new position can only bring the
confirmation earlier, because a confirmed counter needs 0xB8 bytes exactly
eight packets apart.

The kept phase passes one packet for every 1632 bits received up to the
move, and the new phase goes on from the move, so the transmitted packets
that never leave are those whose bits the slip removed and the one packet
cut at the move. For a loss of S bits that is at most ⌈S / 1632⌉ + 1
packets. Codewords that straddle the slip or the move, and those of the new
phase before codeword m, hold bytes taken at the dead alignment, so RS flags
them uncorrectable (a random word is decoded as correct with a probability
below 10^-5). Codewords whose bytes were all received before the slip are
delivered correct. Packets leave in order and none twice, because every
packet of the new phase follows every packet of the kept phase in the
transmitted stream when bits are lost.

These figures count from the first packet of the new phase whose bits are
decoded without error. A whole symbol missing from the ADC stream also moves
the scattered-pilot phase, so the decoded bits stay wrong until the channel
estimator has taken the new pilot phase and the lock state machine has
relocked through LOOP and FILL, and the move follows that relock by the
packets above. Neither a loss of the pilot phase nor a relock marks the
stream, because a mark would drop sync and discard the deinterleaver
contents that the move keeps.

A slip by a whole number of packets that is not a multiple of 8 keeps the
bit position and moves only the group phase. The entry of the kept position
is then confirmed again with the new count (section 3.1), the events of the
table above fall at the same packets, and the move is made at the kept
position. The deinterleaver contents stay aligned, so only the codewords
that straddle the slip fail. Codewords of the new phase that leave before
the move are correct for RS but descrambled at the old group phase, so they
leave flagged by the rules of section 3.6, and those that leave before the
next expected 0xB8 after the move can leave flagged too. A loss of fewer than 17 whole
symbols never gives such a slip, because 1632 is a multiple of 17 and the
bit count of one symbol is not, in every mode, constellation and rate.

3.5 Erased pairs
----------------

A missed sync byte next to erased pairs (``near_erase``) is a miss like any
other. The hold of H packets covers the erasures that a tuner step or a fade
causes, and the flag acts only on codeword decisions (section 5).

3.6 Codewords of doubtful group phase
-------------------------------------

While sync is held through misses, the kept byte phase, counter and
deinterleaver contents go on passing codewords of a stream that may be dead
(a loss of signal whose decoded bits carry no erasure mark, decoded to a
constant pattern, of which the all-zero codeword is valid for RS) or
slipped by whole packets (section 3.4, correct for RS but descrambled at
the old group phase). Such codewords must never leave unflagged. Two rules
flag them, and a flagged codeword leaves as an uncorrectable one does:
``o_ts_tuser[1]`` high on all its bytes and the transport error indicator
set, with its payload as decoded. Neither rule changes the RS decision or
the status counters (section 9).

.. table:: Flag rules of doubtful group phase

   ====================================  ===============================================================
   Rule                                  Codewords flagged
   ====================================  ===============================================================
   Wrong first byte                      A codeword that RS finds correct whose corrected first byte
                                         is not the sync byte that the kept counter expects for it
                                         (0xB8 at a group start, 0x47 at any other packet), and every
                                         codeword after it up to, not including, the first codeword
                                         that RS finds correct and that starts a group with 0xB8.
                                         Gaining sync ends the rule, a move does not
   Moved group phase                     Every codeword whose first byte leaves the deinterleaver
                                         while the moved-phase state holds
   ====================================  ===============================================================

The moved-phase state is set once both of the following bytes have arrived
at the kept position, in either order, while the kept counter is confirmed:
a 0xB8 where the counter expects 0x47, and a 0x47 where it expects 0xB8 (a
group start). The expected 0xB8 of a group start clears both, and so do a
loss and a gain of sync and a move to another position. A move at the kept
position leaves them, because its sync byte has already left with the old
counter (section 3.3). A slip by whole packets that are not a multiple of
8 brings both within 8 packets of the slip: the first 0xB8 of the new phase
falls off the kept group start, and the new phase puts 0x47 on the kept
group start. The first codeword of the new phase, whose sync byte is the
first to arrive after the slip, leaves the deinterleaver 11 packets after
that byte, so it and every later codeword of the new phase carry the state.
The state travels with each codeword from the deinterleaver output through
the decoder stages, so a codeword decoded before the state is set is not
flagged by it. A single sync byte corrupted into the other value, as the
error cases of section 11 list, never sets the state on its own, and the
expected 0xB8 of the next kept group start clears what it left.

The first rule needs no sync byte at all: it acts on the decoded codeword,
whose first byte RS has corrected, so noise on a sync byte never triggers
it. A codeword that RS finds correct with the wrong first byte comes only
from a dead or slipped stream, or from a decoding error, whose probability
is below 10^-5 for a random word. Its span covers the all-zero codewords of
a dead stream, which begin with 0x00, and the codewords of a slip that reach
a kept group start. The flag ends at the first correct group start, so after
a loss of signal that keeps the bit position, up to 7 correct codewords
before that group start also leave flagged.

A flat fade or an SFN switch that the loops ride through brings neither
rule into play: its codewords are either flagged by RS (erased pairs,
section 5) or correct with the right first byte, and the sync bytes at the
kept position are the expected ones or misses. Every codeword that decodes
correctly then leaves unflagged.

4. Forney deinterleaver
=======================

The transmitter delays branch j by 17·j bytes and the deinterleaver delays
branch j by 17·(11 − j) bytes, so every byte is delayed by 2244 bytes end to
end. The byte after the sync byte goes to branch 1, and every sync byte falls
on branch 0. The eleven delayed branches share one memory of 1122 bytes with
one pointer per branch, and branch 11 passes straight through.

The fill count restarts at lock. Output begins with the first codeword that
starts a group and whose bytes all arrived after lock, once the packet
counter is confirmed. Because every codeword is delayed by 11 packets, this
is decided at the sync byte of packet n + 11 for codeword n. From then on
every codeword leaves, correct or flagged, until sync is lost or a restart
arrives. A missed sync byte while sync is held changes neither the fill
count nor the branch of any byte.

A move to another phase (section 3.3) keeps the fill count and the output,
and its sync byte starts branch 0, so the packet that it cuts short gives
fewer bytes to its later branches. Every branch is a delay line counted in
its own bytes, so a codeword whose bytes all arrive after the move leaves
aligned. The output codeword that the cut shortens is discarded by the
syndrome stage when the next first byte arrives, and leaves no doubt tag.

The ``delivering`` status is set in the cycle after the first byte of the
first codeword after lock leaves the descrambler for the packet FIFO, and it
is cleared with ``sync`` (loss of sync, a restart bit or a flush). It stays
set while sync is held through misses and across a move. The lock state machine enters LOCKED
on it, so a receiver that reports lock is always delivering packets. The time from lock to ``delivering`` is the Forney fill
of 11 packets, the wait for the next group start (up to 7 packets, and until
the counter is confirmed) and the decoder latency of section 8. A lock on data bytes that happen to match
a sync value is never confirmed and produces no output.

5. Reed-Solomon decoder
=======================

The code is RS(204,188), shortened from RS(255,239) over GF(256) with
p(x) = x^8 + x^4 + x^3 + x^2 + 1 and generator roots alpha^0 to alpha^15.
The first received byte is the coefficient of x^203. Three stages work
concurrently on three codewords, each with its own slot of a 3 x 204 byte
codeword memory.

.. table:: Decoder stages

   ===============  ==========================================  ======================
   Stage            Work                                        Clocks per codeword
   ===============  ==========================================  ======================
   Syndromes        16 syndromes by Horner's rule, codeword     one per byte
                    written to its slot
   Key equation     16 Berlekamp-Massey iterations, then the    49
                    16 evaluator coefficients
   Chien and        204 search steps, 7 clocks per error        394 + 7·n
   Forney           value, 188 corrected bytes read out
   ===============  ==========================================  ======================

Error values are e = Ω(x)/Λodd(x) at each root x = alpha^-d, and the division
uses d^254 built by repeated squaring. A codeword is uncorrectable when the
locator degree exceeds 8, when the number of roots in the 204 positions
differs from the locator degree, or when an error value is zero. An
uncorrectable codeword leaves uncorrected. These rules decide exactly as a
bounded-distance decoder of radius 8 does.

Each byte carries the ``near_erase`` flag of its last bit through the
deinterleaver. A codeword with more than 8 such bytes is uncorrectable
whatever its syndromes, because erased pairs decode to a constant bit
pattern and a codeword made wholly of zero bytes is valid. A codeword of
zero bytes with no such marks is flagged by the first byte rule of section
3.6. In 8K one erased
64-QAM symbol covers 16 packets, which is more than the 12 that a
deinterleaved codeword spans.

6. Descrambler
==============

The sequence generator 1 + X^14 + X^15 has 15 stages. Bit i of
``i_ed_seed`` loads stage i + 1, and the output, stage 14 XOR stage 15, is
shifted into stage 1. The transmitter initialization 100101010000000 of stages
1 to 15 is therefore seed 0x00A9. The generator is reloaded at the sync byte
of every packet that the packet counter marks as a group start, and does not
step during that byte. It steps eight times during each of the other seven
sync bytes without being applied, and its output is XORed onto every other
byte, first bit on the MSB.

Every output sync byte is 0x47. An uncorrectable packet, and a packet of
doubtful group phase (section 3.6), leaves with bit 7 of byte 1 (the
transport error indicator) set and ``o_ts_tuser[1]`` high on all its bytes.

7. Packet FIFO and output
=========================

The FIFO holds 16 packets of 188 words of 10 bits (byte, first-byte flag,
error flag). A packet is admitted at its first byte only if fewer than 16
packets are stored, counting the packet being read until its last byte is
taken. Otherwise the whole packet is dropped, ``drop_count`` is incremented and
``drop_pulse`` is high for one clock. The sink never sees a partial packet,
and a packet whose first byte has been read from the FIFO memory always
completes.

The output follows AXI4-Stream. Once ``o_ts_tvalid`` is high it stays high,
and ``o_ts_tdata``, ``o_ts_tlast`` and ``o_ts_tuser`` stay stable, until
``i_ts_tready`` is high. A packet can follow the one before it with no idle
clock.

A flush returns every state of the unit to its reset value except the
whole packets in the FIFO. A packet already on the bus completes, and the
packets stored behind it are delivered in order after it, ahead of any packet
decoded after the flush. Reads go on while the flush lasts. Only a partly
written packet is lost, because the write pointer returns to the base of that
packet and the packet count is left alone. Bytes offered during a flush are
ignored, so a packet whose first byte falls in the flush is neither admitted
nor counted as dropped. Counters restart from zero.

A reset returns every state to its reset value, a packet on the bus included,
so ``o_ts_tvalid`` is low from the first clock after the reset. A bit offered
on that clock is taken.

8. Latency
==========

From the clock that takes the last bit of a codeword's final deinterleaver
slot, the first byte of its packet is valid on AXI4-Stream after about
451 + 7·n clocks, where n is the number of roots found. This figure is
counted from the pipeline and was not measured. The deinterleaver adds 2244
bytes, 11 packet periods.

9. Registers and status
=======================

The unit reads the following register fields.

.. table:: Registers used

   ==============  ======  ===========================================================
   Field           Bits    Use
   ==============  ======  ===========================================================
   sync_confirm    4       Consecutive sync bytes at one position for lock, 0 acts as 1
   sync_other      4       Confirmations of another phase that move sync to it, 0 acts
                           as 1
   sync_hold       8       Misses in a row at the kept position that lose sync, 4 packets
                           per LSB, 0 acts as 1
   ed_seed         15      Descrambler seed, sampled at every group start
   ==============  ======  ===========================================================

The status output carries the following fields. Counters are 32 bits, wrap,
and restart at reset and flush.

.. table:: Status

   ================  ==============================================================
   Field             Meaning
   ================  ==============================================================
   sync              Sync held, also while it is held through misses
   delivering        Sync is held and a packet has left the decoder since it was
                     gained
   packet_count      Codewords decoded, correct or not
   corrected_bytes   Byte errors corrected, parity bytes included
   corrected_bits    Bit errors corrected, parity bytes included
   uncorrectable     Codewords found uncorrectable
   drop_count        Packets dropped at the full FIFO
   drop_pulse        One clock per dropped packet
   ================  ==============================================================

10. Memories
============

All memories are instances of ``cdm_ram_1r1w``. A read and a write of one
address in the same clock return the old word, which the deinterleaver relies
on.

.. table:: Memories

   ====================  =============  ========================================
   Memory                Size           Use
   ====================  =============  ========================================
   Hunting memory        1632 x 9       One entry per bit position
   Deinterleaver         1122 x 9       Eleven delay lines, byte and flag
   Codeword memory       612 x 8        Three codeword slots
   Packet FIFO           3008 x 10      16 packets
   ====================  =============  ========================================

The output queue of 4 x 11 bits is a ``cdm_fifo``.

11. Error cases
===============

The unit handles the following cases.

.. table:: Error cases

   ============================================  =================================================
   Case                                          Behavior
   ============================================  =================================================
   Codeword with more than 8 byte errors         Flagged, payload uncorrected, TEI set
   0xB8 byte of a group start destroyed          Counter runs on, the group is descrambled right
   0x47 corrupted into 0xB8 before confirmation  Counter phased again by the next 0xB8, output
                                                 waits for its confirmation
   Fewer than H misses in a row                  Phase, counter and deinterleaver kept, every
                                                 packet passed on, correct or flagged
   Sync value at the kept position that is not   A miss
   the expected one
   H misses in a row                             Sync lost at a codeword boundary
   Misses next to erased pairs                   Misses as any other, codewords with more than
                                                 8 flagged bytes are flagged
   Slip of the bit stream with no ``restart``    Sync moved after O confirmations of the new
                                                 phase with the deinterleaver contents kept
                                                 (section 3.4), codewords of the moved group
                                                 phase flagged (section 3.6)
   Dead stream while sync is held                Correct codewords with the wrong first byte
                                                 flagged up to the next correct group start
                                                 (section 3.6)
   ``restart`` on a bit                          Sync lost at once, counter and fill restart,
                                                 partial codeword discarded
   Data bytes matching a sync value              With a low ``i_sync_confirm`` lock may be
                                                 declared on data, never confirmed, and lost
                                                 after H misses or moved after O confirmations
                                                 elsewhere
   FIFO full at a first byte                     Whole packet dropped and counted
   Flush during output                           Packet on the bus completes, stored packets are
                                                 delivered, a partly written packet is discarded
   ============================================  =================================================

12. Assertions
==============

The RTL carries concurrent assertions for the bit spacing of 4 clocks, the
AXI4-Stream hold rules, the output queue and packet count bounds, whole-packet
admission, the FIFO state after a flush, the sync byte on branch 0 except at
a move, lock on a
sync byte, a confirmed packet counter that only advances, output starting at a
group start, a stage receiving a codeword only when idle, a
constant error flag within a packet, a 0x47 output sync byte,
``delivering`` only with ``sync``, a doubt tag queue that neither overruns
nor underruns, bounded counts of misses and
confirmations, no kept sync byte counted as another position, a move only
while sync is held and never with a bit, a gain or a loss, and a kept
position that moves only while sync is not held or at a move.

13. Verification
================

Expected values come from reedsolo with the field above and from a
transmitter model of the tests (RS encoder, Forney interleaver, energy
dispersal, sync bytes), never from the RTL. Each test runs in the simulator
and in Verilator.

.. table:: Tests

   ==================  =========================================================================
   Test                Content
   ==================  =========================================================================
   ``rs_decoder``      366 codewords with 0 to 32 byte errors against reedsolo: decision,
                       corrected bytes, corrected bits and every output byte
   ``outer_pfifo``     FIFO alone against an admission and flush model: random backpressure
                       with overflow, 20 packets into a stopped sink, flush with a packet on
                       the bus, four stored and one partial, flush of a partial packet alone,
                       long flush of a full FIFO, random flushes of 1 to 4 clocks, reset in
                       mid-traffic
   ``outer_stream``    Full unit on 2,633,055 bits in 21 segments: lock at all 8 group phases
                       with ``i_sync_confirm`` of 1, 3 and 8 in turn, restarts after gaps that
                       are not multiples of 8 (once 126 packets with sync bytes still in
                       step), 150 packets hunted from a random bit with ``i_sync_confirm`` 1
                       (locks on data, lost, then found), random correctable and
                       uncorrectable codewords, 0xB8 of a group destroyed, 0x47 turned into
                       0xB8 before lock, after the first 0xB8 and after confirmation, two
                       missed sync bytes, flush with a packet on the bus and two stored, reset
                       with a packet on the bus, loss of sync in noise at a hold of 4 packets.
                       Held sync: 20 flagged packets of zero bits and 40 unflagged packets of
                       noise ridden through with every packet passed on, a restart mark on a
                       stream that continues in step (sync lost at once), a burst of 21
                       packets at a hold of 12 with the unexpected sync value at two kept
                       sync bytes (sync lost at the twelfth miss), and one symbol removed
                       with no restart mark, 31,752 bits (8K 64-QAM rate 7/8) at
                       ``i_sync_confirm`` 3 and ``i_sync_other`` 3, and 1,512 bits (2K QPSK
                       rate 1/2) at 10 and 5, and three and five whole packets (group phase
                       moved, bit position kept) at 3 and 3. The model runs the search on
                       every bit position by the rules of section 3 and the deinterleaver on
                       the bytes passed on, so the codewords cut or straddling a move are
                       compared byte for byte. Every packet is compared with the model, and
                       after each slip the first correct packet of the new phase and the
                       transmitted packets that never left are checked against the bounds of
                       section 3.4. ``delivering`` must never be high without ``sync`` and
                       must have risen once a packet has left.
   ==================  =========================================================================

The results are listed below. The ``outer_stream`` figures were measured by
``make test TESTS=outer_stream`` (seed 1) in the simulator, with and without
random initial values, which gave the same figures.

.. table:: Measured results

   ==================  ====================================  ===================================
   Test                Figure                                Result
   ==================  ====================================  ===================================
   ``rs_decoder``      Decisions equal to reedsolo           366 of 366, 0 byte mismatches
   ``outer_pfifo``     Drops equal to the admission model    61 of 61 (seed 1), 4 of 4 at a
                                                             stopped sink, 1 of 1 at a full FIFO
   ``outer_pfifo``     Packets equal to the flush model      347 delivered (seed 1), 61 partial
                                                             packets lost in 728 flush clocks
   ``outer_stream``    Packets equal to the model            1,162 received, 235 flagged,
                                                             0 mismatches, 0 unflagged wrong
   ``outer_stream``    First correct packet of the new       12 (8K, bound 17), 18 (2K, bound 19),
                       phase after a slip, counted from      5 (3 packets, bound 17),
                       packet 0                              10 (5 packets, bound 17)
   ``outer_stream``    Transmitted packets that never left   20 (8K, bound 21), 1 (2K, bound 2),
                       around a slip                         3 (3 packets, bound 4),
                                                             5 (5 packets, bound 6)
   ``outer_stream``    Packets lost at the flush             0, the bus packet and 2 stored
                                                             packets delivered
   ``outer_stream``    Packets lost at the reset             3, the bus packet included
   ``outer_stream``    Counters after the flush              Equal to the model
   ``outer_stream``    Rises of ``delivering``, clocks with  22, 0
                       it high without ``sync``
   ==================  ====================================  ===================================
