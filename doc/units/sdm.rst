===========================================
Symbol deinterleaver and demapper (cdm_sdm)
===========================================

1. Design
=========

``cdm_sdm`` takes the equalized data cells of a symbol in ascending carrier
order, undoes the symbol interleaver, turns every cell into soft bit metrics,
undoes the bit interleaver and inserts the punctured bits. It hands the
depunctured pairs to the Viterbi decoder on a valid/ready stream. The chain
runs in four sub-modules:

.. table:: Datapath

   ==========================  =====================================================
   Module                      Function
   ==========================  =====================================================
   ``cdm_sdm_symbol``          Single-buffer symbol deinterleaver, erased-cell fill
   ``cdm_sdm_demap``           Soft metrics, one bit per clock, bit permutation
   ``cdm_sdm_depuncture``      Double block buffer, depuncturer, pair queue
   ``cdm_sdm_tables``          H(q) and bit permutation tables on the
                               configuration bus
   ==========================  =====================================================

Every setting comes from the descriptor of the symbol: mode, constellation,
rate, ``sym_idx`` bit 0 (parity) and ``seq_break``. The private types and
constants are in ``cdm_sdm_pkg``.

2. Ports
========

The unit has the ports below besides ``i_clk``, ``i_rst_n`` and ``i_flush``.

.. table:: Ports

   ============  ===  ================  =====================================================
   Port          Dir  Type              Function and timing
   ============  ===  ================  =====================================================
   i_eq_valid    in   logic             Data cell strobe, at least 32 clocks apart
   i_eq          in   ``eq_beat_t``     Cell z, CSI, ``first`` and ``last`` of the symbol
   i_eq_desc     in   ``desc_t``        Descriptor, read on every beat
   i_cfg_req     in   ``cfg_req_t``     Table request, held until ready
   o_cfg_rsp     out  ``cfg_rsp_t``     Ready for one clock, read data with it
   o_pair_valid  out  logic             A pair is offered, held until taken
   i_pair_ready  in   logic             The decoder takes the pair in this clock
   o_pair        out  ``pair_beat_t``   Depunctured pair, stable while offered
   o_status      out  ``sdm_status_t``  Count of symbols with a wrong data-cell count
   ============  ===  ================  =====================================================

An assertion reports data cells closer than 32 clocks. The decoder needs up
to 21 of these 32 clocks per cell at 64-QAM rate 7/8.

3. Symbol deinterleaver
=======================

3.1 Addressing
--------------

The reference chapter (OFDM for Digital Broadcasting Applications, section
3.4.1) defines the transmitter as y[H(q)] = y'[q] on even symbols and
y[q] = y'[H(q)] on odd symbols, where y' is the cell vector in coded order
and y the vector in carrier order. The receiver must return y'[q] for
q = 0 to N−1.

Cell p of an even symbol is written at address p, so address m holds y[m].
One symbol later output q is read at address H(q), which holds
y[H(q)] = y'[q]. Cell p of an odd symbol is written at address H(p), so
address H(p) holds y[p] = y'[H(p)], which means address m holds y'[m]. One
symbol later output q is read at address q.

Both rules use one address per slot. During an odd symbol, the slot of
input p reads address H(p), which returns output p of the preceding even
symbol, and then writes input p at the same address. During an even symbol,
the slot of input p reads and writes address p. Every address is read before
it is written, so one 6048-word buffer holds both symbols and the output
runs in lockstep with the input, one symbol late. The read and the write of
a slot are two clocks of the single-port RAM.

3.2 Readout rules
-----------------

A stored symbol is read out during the next symbol. Its readout is clean
when all of these hold:

* it had exactly 1512 (2K) or 6048 (8K) beats, counted from ``first`` to the
  next ``first`` or to its ``last``,
* the next symbol has the other parity and the same mode,
* no erased cells are still owed from an earlier readout.

Otherwise every cell of the readout is erased. Erased cells need no RAM data
and are produced by a fill engine at one cell per 32 clocks from a queue of
four runs. A clean readout that its successor cuts short (fewer beats than
the stored symbol) owes the rest of its cells, which the fill engine then
supplies as erased cells. Every readout therefore delivers exactly 1512 or
6048 cells, a whole number of bit-interleaver blocks and puncturing periods.

The first symbol after reset or flush has no predecessor and produces no
output, and the last symbol before a flush is never read out. Beats outside
a symbol (after ``last`` and before the next ``first``) are dropped. Beats of
a symbol past its nominal count are neither written nor read.

A symbol whose beat count differs from 1512 or 6048 increments
``erased_count`` when the next symbol opens. A parity repeat or a mode
change erases the readout without being counted.

The first symbol after a flush is normally stamped before the
scattered-pilot phase is decided, with ``sym_idx`` taken from the window
sequence number, so its parity is wrong in half of the cases and then repeats
the parity of the next symbol. Its readout is erased in that case, and this
erase is kept on purpose. The single buffer writes each symbol in the order
that its own parity selects, and a symbol written in the wrong order could
only be read out correctly through a second buffer. The loss is nil because
that symbol and the following ones up to ``est_valid`` carry no channel
estimate, so their soft values would be 0 in any case. Where the guessed
parity is right, the readout is clean.

4. Soft metrics
===============

The demapper handles one soft bit per clock, bit y0 first. Bits with even
index use the real axis and bits with odd index the imaginary axis. The
metric of an axis follows D(M−1) = r and D(m) = 2^(m+1) − \|D(m+1)\|, with
positive D for bit one, and the output is round(4·D·csi/64) saturated to
±15.

.. table:: Fixed-point steps

   ==========================  ==========================================  ================
   Step                        Operation                                   Format
   ==========================  ==========================================  ================
   Axis scale                  p = z · C                                   signed 32 bits
   Metric                      r = (p + 2^13) >> 14                        signed 17 bits,
                                                                           10 fraction bits
   Recursion                   D(m) = 2^(m+1) ∓ D(m+1), by the sign         exact
   CSI product                 s = D · csi                                 signed 26 bits
   Soft value                  (s + 2^13) >> 14, saturated to ±15          signed 5 bits
   ==========================  ==========================================  ================

The scale C is round(√A · 4096) with A = 2, 10 or 42:

.. table:: Axis scale constants

   =============  =======  ================
   Constellation  C        Error of C
   =============  =======  ================
   QPSK           5793     +0.381
   16-QAM         12953    +0.311
   64-QAM         26545    −0.114
   =============  =======  ================

For \|z\| ≤ 32768 the scale error adds at most 7.4·10^-4 ASK units to r and the
rounding of r at most 4.9·10^-4. The recursion keeps the absolute error,
so D is within 1.23·10^-3 of the exact value, and 4·D·csi/64 within 0.020
LSB for csi up to 255. The result equals the rounded exact value except where
that value lies within 0.020 LSB of a half, and halves are rounded up. The
worst error at the unit boundary is therefore one LSB. An erased cell gives
soft 0 with the erase flag on every bit.

5. Bit deinterleaver
====================

A block holds 126 cells (252, 504 or 756 soft bits). Soft bit j = c·v + i
(cell c of the block, bit i of the cell word) is written at position n, the
table entry j of the constellation, and the reader takes positions 0 to
126·v − 1 in order. The block buffer is one RAM of two 756-word banks. The
writer fills one bank while the reader empties the other. A full block takes
126 · 32 = 4032 clocks to write and at most 2646 clocks to read at 64-QAM
rate 7/8, so the writer only waits for a bank if the decoder stalls. Cells
wait in a four-entry queue meanwhile, and an assertion reports a queue
overflow or a write into a bank that is still being read.

6. Depuncturer
==============

The reader takes one soft value per clock while the pair queue has room and
forms pairs with the puncturing pattern of the block's rate. X is the
G1 = 171 branch, and where both are sent X comes first. Punctured bits leave
as soft 0 with the erase flag set. The pattern restarts at the first soft
value of every symbol.

.. table:: Puncturing patterns

   ======  ==================  ==================
   Rate    X row               Y row
   ======  ==================  ==================
   1/2     1                   1
   2/3     1 0                 1 1
   3/4     1 0 1               1 1 0
   5/6     1 0 1 0 1           1 1 0 1 0
   7/8     1 0 0 0 1 0 1       1 1 1 1 0 1 0
   ======  ==================  ==================

``restart`` is set on the first pair of every symbol whose descriptor has
``seq_break``, erased readouts included. The pair queue holds four pairs.

7. Configuration tables
=======================

The unit reads no register field. The control unit loads its tables over the
configuration bus, and the bank answers every request one clock after it
takes it. It takes a
request in a clock in which the addressed RAM has no datapath access. The
H(q) RAM is read once per input beat and the permutation RAM for at most six
consecutive clocks per cell followed by at least three free ones, so a
request waits at most 7 clocks. Read data is valid with ready. A request
for another table id or past the end of a table is answered with zero and
writes nothing. A flush leaves the table contents alone.

.. table:: Tables

   ====================  =======  =======  ==========================================
   Table                 Entries  Width    Content
   ====================  =======  =======  ==========================================
   ``TABLE_HQ_2K``       1512     13 bits  H(q), 2K
   ``TABLE_HQ_8K``       6048     13 bits  H(q), 8K
   ``TABLE_PERM_QPSK``   252      10 bits  Position n of soft bit j
   ``TABLE_PERM_16QAM``  504      10 bits  Position n of soft bit j
   ``TABLE_PERM_64QAM``  756      10 bits  Position n of soft bit j
   ====================  =======  =======  ==========================================

8. Latency and memories
=======================

Output cell q of a symbol leaves the symbol deinterleaver three clocks after
input beat q of the next symbol. Its soft bits reach the block reader once
the block of 126 cells that holds it is complete, at most 4,010 clocks later,
and the reader needs up to 2,646 clocks per block at the decoder's pace.

.. table:: Memories

   ======================  ==================  ============  =========================
   Memory                  Size                Wrapper       Use
   ======================  ==================  ============  =========================
   Symbol buffer           6048 x 40           cdm_ram_sp    z and CSI of one symbol
   H(q) tables             7560 x 13           cdm_ram_sp    8K at 0, 2K at 6048
   Permutation tables      1512 x 10           cdm_ram_sp    QPSK, 16-QAM, 64-QAM
   Block buffer            1512 x 6            cdm_ram_1r1w  Two banks of 756
   Queues                  4 runs, 4 cells,    cdm_fifo      Flops
                           4 pairs
   ======================  ==================  ============  =========================

9. Status and error cases
=========================

``o_status.erased_count`` counts symbols with a wrong data-cell count since
reset or flush. The other error cases are covered by assertions in
simulation: data cells closer than 32 clocks, overflow of the run queue, the
cell queue or the pair queue, a block completed into a full bank, a symbol
that does not start on a block or a puncturing period, and a bank request
not served within 16 clocks.

10. Measured results
====================

The results below come from the unit tests with seed 1.

.. table:: Measured results

   ==========================================  ===============  ===========================
   Figure                                      Test             Result
   ==========================================  ===============  ===========================
   Pairs against the reference, 17 2K and      ``sdm_stream``   114,534 pairs, flags exact
   3 8K symbols, all constellations and rates
   Soft value error                            ``sdm_stream``   at most 1 LSB, 99.9 % exact
   Erased readouts (two short symbols, one     ``sdm_stream``   all pairs erased,
   without ``last``, parity repeat after a                      ``erased_count`` 2
   lost symbol and at the first symbol after
   a flush, mode change, cut-short
   remainders)
   Longest bank wait while running             ``sdm_stream``   7 clocks
   Table reads and rewrites during the stream  ``sdm_stream``   1,852 each, all match, 3
                                                                reads out of range give 0
   Decoded bits through ``cdm_vit``,            ``vit_chain``    23,616 bits, no error
   64-QAM rate 7/8, team transmitter model
   Cell queue peak, clocks waiting for a bank  ``vit_chain``    1 of 4, 0
   ==========================================  ===============  ===========================
