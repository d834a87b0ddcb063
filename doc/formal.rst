=====================================
Chertsey-DEMOD Formal Proofs
=====================================

1. Design of the Proofs
=======================

Six blocks carry properties that random simulation checks least well: the
synchronous FIFO ``cdm_fifo``, the packet FIFO of the outer decoder
(``cdm_outer_pfifo``), the APB slave of the control unit (``cdm_ctrl_apb``),
the symbol buffers of the FFT (``cdm_fft``), the buffer of the symbol
deinterleaver (``cdm_sdm_symbol``) and the lock state machine
(``cdm_ctrl_lock``). Each is proved by SymbiYosys with the Yosys SystemVerilog
front end, through a small harness in ``formal/`` that instantiates the
unchanged RTL. Every proof is unbounded. The harnesses are read with
``SYNTHESIS`` defined, so the RTL's own concurrent assertions take no part in
the proofs and run in simulation only.

The proof front end takes immediate assertions, or a clocked assertion of a
single expression, and no implication or sequence. A harness therefore keeps
its own history registers (the previous cycle's handshake, a transfer's age, a
tagged word's place) and states every property as one expression over the
present cycle. The same properties are written as concurrent SVA, with
implications and sequences, in a simulation test per block for the first
three (section 5) and at the end of the RTL module itself for the last three,
where they run in every test that contains the module.

The proofs are listed below.

.. table:: Proofs

   ==========================  ================================  =========================  ==================  ============
   Proof                       Design and size                   Engine                     Result              Run time (s)
   ==========================  ================================  =========================  ==================  ============
   ``cdm_fifo`` prove          ``cdm_fifo``, DEPTH 4, WIDTH 4    abc pdr                    Proved, unbounded   11
   ``cdm_outer_pfifo`` stream  Full size: 188-byte packets,      smtbmc yices, k-induction  Proved, unbounded   5
                               16 packets, 4-word output queue   of depth 8
   ``cdm_outer_pfifo`` data    As above                          smtbmc yices, k-induction  Proved, unbounded   23
                                                                 of depth 8
   ``cdm_ctrl_apb`` bounded    Bank answers within 16 clocks     abc pdr                    Proved, unbounded   58
   ``cdm_ctrl_apb`` watchdog   Silent or late bank               abc pdr                    Proved, unbounded   107
   ``cdm_fft`` prove           Full size, engine, read-out and   smtbmc yices, k-induction  Proved, unbounded   10
                               impulse-response memory cut out   of depth 6
   ``cdm_sdm_symbol`` prove    Full size, buffer array cut out   abc pdr                    Proved, unbounded   2
   ``cdm_ctrl_lock`` prove     Full size                         smtbmc yices, k-induction  Proved, unbounded   6
                                                                 of depth 4
   ==========================  ================================  =========================  ==================  ============

Three cover tasks check that the harnesses reach their interesting states.
The FIFO cover returns a tagged pair in step 3 and fills the FIFO with a
tagged word inside in step 5. The APB covers complete a partial-strobe write
after its read and write bank cycles in step 6, and a watchdog ending with
PSLVERR in step 66. The FFT covers write the second beat of a window and
restart a window at a new first beat in step 3. The deinterleaver covers
write a cell at an H(q) address after its read, and flush between a read and
its write, in step 4. The lock covers reach LOCKED, and a restart from SYNC
on its timeout, in step 8, and a fall of ``o_lock`` on the fit with the state
kept in LOCKED in step 9.

2. Running the Proofs
=====================

``make formal`` runs every ``.sby`` file under ``formal/`` in parallel, with
all of its tasks, in ``build/formal``. It fails when any task fails, errors,
times out or ends undecided, when no ``.sby`` file is found and when ``sby``
is missing. Each task has a time-out of 270 s or less. The run times in
section 1 are wall times. Those of the first three proofs were measured on 8
cores that other jobs were also loading. Those of the last three come from
the last run of ``make formal JOBS=2``, which passed every task in 3 min 50 s
of wall time (3 min 16 s of processor time) while the load average on the 8
cores fell from 26 to 12. In that run the APB watchdog task took 228 s. An
earlier run with ``JOBS=1`` at a load average of 28 failed, because that task
reached its 270 s time-out.

3. Properties
=============

3.1 Synchronous FIFO
--------------------

The harness keeps its own occupancy count, which is cleared by reset and
flush and follows every push and pop. Two words are tagged on their push by
free inputs, the second after the first. Each tag records the word's value and
the number of words ahead of it, and counts that number down on every pop.
The pop that finds no word ahead must return the tagged value. Because the
tagged words are arbitrary, every word leaves exactly once, in order and with
its value, so nothing is lost or duplicated.

The environment starts in reset and respects the module's own rule of no push
when full and no pop when empty, judged on the harness count. Data, flush and
reset are free in every cycle.

.. table:: Synchronous FIFO properties

   ===================  =================================================================
   Property             Statement
   ===================  =================================================================
   a_count              ``o_count`` equals pushes minus pops since the last reset or flush
   a_empty, a_full      The flags equal a count of 0 and a count of DEPTH
   a_count_bound        ``o_count`` never exceeds DEPTH
   a_flush_empties      The cycle after a flush the FIFO is empty with a count of 0
   a_first_once         The first tagged word leaves at its own pop with its value
   a_second_once        The second tagged word leaves at its own pop with its value
   a_pair_order         The second tagged word never leaves before the first
   ===================  =================================================================

3.2 Packet FIFO
---------------

``cdm_outer_pfifo`` has no parameter for the packet length or the number of
packets, so it is proved at its full size. The packet memory of 3008 words
(an array of 4096 in the behavioral form of ``cdm_ram_1r1w``, whose words
past 3008 are never written or read) is removed from the proof and its read
data is left free, except for one
tracked word. The tracked word is the word of a tagged byte, at the address
that the design writes it to, and a read of that address returns the word
with the old-word-first rule of ``cdm_ram_1r1w``. The abstraction admits every
behaviour of the real memory, so a property proved with it holds for the
design.

The harness models the packet count of the unit specification. A packet is
admitted at its first byte when fewer than 16 packets are stored, counting
the packet being read until its last byte is taken. The count rises when an
admitted packet's last byte is written and falls when a last byte is taken
at the output. A flush drops only the packet being written. One admitted
packet can be tagged, and one of its bytes. The tag records the byte's
value, error flag and place, and the number of stored packets ahead of the
packet when it is complete, which every delivered last byte counts down. When
no packet is left ahead, the output byte at the tagged place must carry the
tagged byte.

The environment starts in reset. The source sends packets of 188 bytes with
``i_first`` on byte 1, ``i_last`` on byte 188 and ``i_error`` constant over a
packet. After a flush it either restarts at a first byte or carries on with
the interrupted packet, by free choice. Valid, data, ready, flush and reset
are free in every cycle.

.. table:: Packet FIFO properties

   ===================  ===========================================================================
   Property             Statement
   ===================  ===========================================================================
   a_reset_quiet        ``o_ts_tvalid`` is low in the cycle after a reset cycle
   a_tvalid_held        ``o_ts_tvalid`` stays high until ``i_ts_tready``
   a_payload_held       ``o_ts_tdata``, ``o_ts_tlast`` and ``o_ts_tuser`` are stable until
                        ``i_ts_tready``
   a_tlast_188          ``o_ts_tlast`` is high on exactly every 188th byte delivered since reset,
                        so no partial packet leaves, a flush included
   a_drop_rule          ``o_drop_pulse`` is high exactly in the cycle after a first byte that
                        meets 16 stored packets
   a_stored_bound       At most 16 packets are stored
   a_output_stored      ``o_ts_tvalid`` is high only while a packet is stored
   a_progress           A stored packet never sees ``o_ts_tvalid`` low for more than 3 cycles
                        in a row
   a_tag_written        The tagged byte is written to the packet memory
   a_tag_order          The tagged byte leaves in its packet's turn, at its place, with its value,
                        its error flag on ``o_ts_tuser[1]`` and ``o_ts_tuser[0]`` high only on
                        byte 1
   ===================  ===========================================================================

The tagged packet is arbitrary, so every admitted packet that is complete
before a flush leaves once, in order and whole. A packet at a full FIFO is
counted as dropped instead. Together with a_output_stored and a_tlast_188, no
packet is created, repeated or cut.

The proof runs by induction. Invariants named ``inv_*`` tie the harness
models to the design state, which the harness reads by hierarchical name.
They state that the model count and write state equal the design's, that
the write base lies one packet slot past the read base for every stored
packet, that the bytes
fetched equal the bytes delivered plus those in the output queue and in
flight, that each queued word carries the last flag of its place, and that
the tagged word sits at its address, in flight or in the queue as its place
requires. The invariants are proved along with the properties.

3.3 APB Slave
-------------

The master follows APB4. A setup cycle is followed by an access cycle, and
address, direction, data and strobes stay stable until the completing cycle.
A master may hold an access cycle through a reset, so the cycle after a
reset is free. Register read data, the register error and the position list
data are free inputs.

The bank that owns the table of a request (``cdm_chest`` for the
interpolator, ``cdm_sdm`` for the others) is modelled in two ways. In the
bounded task it raises ready only while a request is valid and at the latest
16 clocks after the first clock of the request. In the watchdog task both
banks are free. The bank that does not own the table is free in both tasks,
because its answer must be ignored.

The harness follows each transfer from the first cycle with ``i_psel`` high
while no transfer is open, and counts its age. The wait states allowed are
given below.

.. table:: Wait-state bounds

   ============================================  =======  ========
   Access                                        Bounded  Watchdog
   ============================================  =======  ========
   Register, position list, address error,       0        0
   write with every strobe low
   Bank read, or write with every strobe high    17       64
   Bank write with some strobes low              34       128
   ============================================  =======  ========

The APB properties are listed below.

.. table:: APB slave properties

   ======================  ================================================================
   Property                Statement
   ======================  ================================================================
   a_progress              ``o_pready`` comes within the wait-state bound of the access
   a_ready_in_access       ``o_pready`` only in an access cycle of an open transfer
   a_error_in_completion   ``o_pslverr`` only with ``o_pready``
   a_rdata_in_read         ``o_prdata`` is 0 except in the completion of a read without error
   a_write_in_completion   A register or list write only in the completion of a write
                           without error
   a_error_no_write        A transfer that ends with PSLVERR issued no bank write (bounded
                           task only, because a late bank may have written)
   a_address_error         An address outside the map, or past a table's length, ends with
                           PSLVERR and issues no bank request
   a_local_error           A register access ends with PSLVERR exactly when the register file
                           reports an error, and a list access in range never does
   a_bank_clean            A bank access in range never ends with PSLVERR (bounded task)
   a_request_in_transfer   A bank request is only valid inside a transfer
   ======================  ================================================================

3.4 FFT Symbol Buffers
----------------------

``cdm_fft`` has no size parameter, so it is proved at full size. The
transform engine, the read-out and the impulse-response memory are cut out
of the proof, and their outputs are free except for the contracts below,
which the harness assumes. The symbol buffers drop out, because no property
reads their data.

.. table:: Sub-module contracts assumed by the FFT proof

   ==========================  ======================================================================
   Sub-module                  Contract
   ==========================  ======================================================================
   Engine                      Idle after reset and flush. A start while idle makes it busy in the
                               next clock, and a start while busy is ignored. ``o_done`` is high
                               exactly in the clock after busy falls. Bank enables only while busy.
   Read-out                    Idle after reset and flush. Busy from the clock after a start while
                               idle until the clock after ``o_done``, which comes only while busy.
                               Bank enables only while busy.
   Impulse-response memory     Starts only in the clock a symbol transform ends and never during
                               its own transform. ``o_transform`` is high from the clock after
                               the start until the clock after the engine's done.
   Timing                      The inverse transform ends before the read-out of its symbol
                               (``a_symbol_first`` checks this in simulation)
   ==========================  ======================================================================

The window source is free: valid, first flag, data and descriptor change in
every cycle, and so do flush and reset after the first cycle of reset. The
harness follows the handed symbol through three stages (handed, transformed,
read out), counts the beats of the window being filled and keeps the
descriptor of its first beat.

.. table:: FFT symbol buffer properties

   ===================  ==========================================================================
   Property             Statement
   ===================  ==========================================================================
   a_access_handed      A symbol bank access of the engine, or any access of the read-out,
                        happens only while a symbol is handed and in the buffer it was handed in
   a_fill_apart         A window beat is never written into the buffer of a handed symbol
   a_hand_over_free     A window is handed over only when no symbol is held, or in the clock the
                        held symbol's read-out ends
   a_engine_free        The engine is idle at every hand-over
   a_transform_once     A symbol transform ends only for a handed symbol, once
   a_readout_once       A read-out ends only for a transformed symbol, once
   a_window_whole       A window is handed over only after exactly Nu beats (2048 or 8192 by its
                        mode) since its first beat
   a_window_end         A complete window is either handed over or dropped, never both
   a_descriptor         The symbol's descriptor carries the sequence number, mode and symbol
                        index of the first beat of its own window
   a_break_after_drop   The first symbol after a drop, reset or flush carries ``seq_break``
   ===================  ==========================================================================

Together these say that the engine never reads a bank while it is written,
and that every complete window is handed over once, in order, or counted as
dropped and flagged. Invariants named ``inv_*`` tie the harness stage and
beat count to the design's buffer, fill and break state.

3.5 Deinterleaver Buffer
------------------------

``cdm_sdm_symbol`` keeps one symbol in a single buffer. Each arriving cell
reads the stored cell at its address (arrival order for even symbols, H(q)
for odd ones) and writes itself to the same address. The buffer array is
cut out, since no property reads its data, and the H(q) data input is free.
Cells arrive at least 2 clocks apart, which is weaker than the design's own
rule of one cell per carrier slot (32 clocks). Data, descriptors, flush and
reset are free in every cycle.

.. table:: Deinterleaver buffer properties

   =====================  ======================================================================
   Property               Statement
   =====================  ======================================================================
   a_read_before_write    Every write to the buffer is to the address read in the clock before
   a_write_in_reset       The buffer is never enabled during reset
   =====================  ======================================================================

A cell of the stored symbol is therefore always read before the next symbol
overwrites it. With cells 1 clock apart the proof fails, because the read of
a cell then meets the write of the one before.

3.6 Lock State Machine
----------------------

``cdm_ctrl_lock`` is proved at full size, with every status input, command
and register input free in every cycle, timeouts and tick period included.
A step is entered when the state changes or a flush restarts it. Its ticks
are periods of ``i_tick_clocks`` clocks (at least one) in AGC and CP_SEARCH,
and symbol ticks in INT_SEARCH, LOOP, FILL and SYNC. Because a register write
can change a timeout while a step runs, the limit of a step is the largest
timeout seen since its entry, and at least one tick.

.. table:: Lock state machine properties

   =====================  ======================================================================
   Property               Statement
   =====================  ======================================================================
   a_step_deadline        No step from AGC to SYNC stays entered for more ticks than its limit
   a_idle_leaves          IDLE is left in the clock after acquisition is enabled without a
                          soft reset
   a_lock_locked          ``o_lock`` is high exactly in LOCKED after a clock with the fit
                          condition held (``loop_wait`` bit 2 clear or ``tim_fit`` 1)
   a_locked_from_sync     LOCKED is entered only from SYNC
   a_gained_on_rise       ``lock_gained`` is raised exactly in the clock before ``o_lock``
                          rises
   a_lost_on_fall         ``lock_lost`` is raised exactly in the clock before ``o_lock``
                          falls
   a_relock_cause         A return from FILL, SYNC or LOCKED to an earlier tracking step
                          follows a clock with a lost carrier or sampling loop, phase,
                          estimate or output, never the timing detector or the fit alone
   =====================  ======================================================================

A relock from SYNC or FILL back to an earlier tracking step keeps the design's
count running, which only ends the step sooner than its own limit. The proof
runs by induction, with invariants that tie the harness's clock and tick
counts to the design's counters.

4. Limits
=========

The FIFO is proved at DEPTH 4. Its pointer and count logic is the same for
every depth, and the module asserts its own size rule.

The packet FIFO is proved for well-framed input only, as the descrambler
sends it. A source that breaks the 188-byte framing is outside the proof.
The progress bound is 3 idle cycles and holds whatever the sink does, because
it concerns ``o_ts_tvalid`` only. Packets behind a stalled sink are not
claimed to leave, as that needs a fairness assumption on ``i_ts_tready``.
The induction of depth 8 cannot reach the 188 cycles that the first packet
needs, so a fault in the design shows as a failed induction step (status
UNKNOWN, which ``make formal`` counts as a failure) rather than as a trace.
The simulation test gives the trace (section 6).

The APB proof leaves the field checks of the register file out, since the
register error is a free input. The address map of interface section 3 is
typed into the harness, table lengths included.

The FFT proof holds for the sub-module contracts above. The engine's and
read-out's own sequencing, the transform's data and the bank mapping are
outside it and are covered by ``fft_symbols`` and ``fft_ir``. Liveness (that a
handed symbol is transformed at all) is not claimed, because the engine's
length is free. The windows take 2048 or 8192 beats, far past the induction
depth, so a fault shows as a failed induction step (status UNKNOWN, counted
as a failure) and not as a trace.

The deinterleaver proof covers the order of reads and writes only. That the
H(q) table is a permutation, so that every cell is read exactly once, is
checked by ``sdm_stream`` and the table checks, not by the proof.

The lock proof claims that every step ends in time and that no relock rests
on the timing detector or the fit alone, not which step follows. The
transitions on status, the relock rules and the flush guard are covered by
``ctrl_lock``.

5. Simulation Tests
===================

The properties of the first three proofs run as concurrent SVA in a unit
test of the normal suite, with the same models and tags driven by random
stimulus. Each test
prints ``TEST PASSED`` only when no assertion failed and the stimulus reached
its targets, and ends a hung run with a cycle watchdog.

.. table:: Simulation tests

   =================  ============================================================================
   Test               Stimulus and targets
   =================  ============================================================================
   ``formal_fifo``    40,000 cycles of random push and pop in low and high fill phases, flushes
                      and one reset, at least 1,000 tagged pairs, 100 flushes and 1,000 full
                      cycles
   ``formal_pfifo``   600,000 cycles of 188-byte packets with random gaps, error flags, sink
                      phases from stopped to fast, flushes of 1 to 4 cycles with and without a
                      restart of the source, and resets in mid-traffic. At least 20 drops,
                      200 tagged-byte checks and 500 packets, and flushes with stored packets.
                      Every byte is also checked for ``o_ts_tuser[0]`` and a constant
                      ``o_ts_tuser[1]``.
   ``formal_apb``     6,000 transfers to registers, lists, every table, past table ends and
                      unmapped addresses, with random strobes, register errors, bank delays of
                      0 to 16 clocks, noise on the other bank's ready, silent-bank phases and
                      resets in mid-transfer. At least 100 errors, 50 merged writes and
                      20 watchdog endings.
   =================  ============================================================================

The properties of the FFT, deinterleaver and lock proofs are written as
concurrent SVA in blocks of their own at the end of ``cdm_fft``,
``cdm_sdm_symbol`` and ``cdm_ctrl_lock``, with small checker registers in
place of the harness models. They run in every test that contains those
modules. ``fft_symbols``, ``fft_ir``, ``sdm_stream``, ``ctrl_lock`` and
``top_2k_qpsk`` were run with them and passed.

The design's own check that a bank answers within 16 clocks is switched off
during the silent-bank phases of ``formal_apb``, because those phases break
that rule on purpose.

6. Planted Bugs
===============

Each proof was shown to fail. The bugs below are deliberate test bugs, each
applied to a copy of the RTL in the build folder and never to the product.
The copy was run through its proof and its simulation test.

.. table:: Deliberate test bugs applied to copies

   ====  ======================  ============================================  ==============================  ==========================
   Id    File                    Change                                        Proof result                    Simulation result
   ====  ======================  ============================================  ==============================  ==========================
   F1    ``cdm_fifo.sv``         ``o_full`` at a count of DEPTH - 1            Fails a_full, step 4            Fails a_count, a_flags
   F2    ``cdm_fifo.sv``         Flush no longer clears pointers and count     Fails a_count, a_empty,         Fails a_count,
                                                                               a_flush_empties, step 2         a_flush_empties
   F3    ``cdm_fifo.sv``         Read pointer held when push and pop meet      Fails a_first_once, step 3      Fails a_first_once
   A1    ``cdm_ctrl_apb.sv``     Local write also on an erroring access        Fails a_write_in_completion,    Fails
                                                                               step 2                          a_write_in_completion
   A2    ``cdm_ctrl_apb.sv``     Read-modify-write repeats its read            Fails a_progress, step 19       Fails a_progress
                                                                               (bounded), 66 (watchdog)
   A3    ``cdm_ctrl_apb.sv``     Watchdog one clock late                       Fails a_progress, step 66       Fails a_progress
   P1    ``cdm_outer_pfifo.sv``  Admission with 16 packets stored              Induction fails on              Fails a_drop_rule,
                                                                               a_drop_rule, inv_writing        a_stored_bound
   P2    ``cdm_outer_pfifo.sv``  Last flag on byte 187                         Induction fails on              Fails a_tlast_188,
                                                                               inv_fetch_last                  a_first_flag
   P3    ``cdm_outer_pfifo.sv``  Read base skips a packet at release           Induction fails on              Fails a_first_flag,
                                                                               inv_write_base                  a_error_constant
   P4    ``cdm_outer_pfifo.sv``  Output queue popped without ``i_ts_tready``   Induction fails on              Fails a_tvalid_held,
                                                                               inv_stored, inv_read_index      a_payload_held
   B1    ``cdm_fft.sv``          Fill buffer not swapped at hand-over          Induction fails on inv_buffers  Not run
   B2    ``cdm_fft.sv``          Hand-over when the transform ends, before     Induction fails on              Not run
                                 the read-out                                  a_hand_over_free
   D1    ``cdm_sdm_symbol.sv``   Write address taken from the arrival index    Fails a_read_before_write,      Not run
                                 for odd symbols too                           step 5
   L1    ``cdm_ctrl_lock.sv``    Step timeout one tick late                    Induction fails on              Not run
                                                                               inv_count_limit
   ====  ======================  ============================================  ==============================  ==========================
