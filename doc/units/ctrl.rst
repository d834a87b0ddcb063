==========================
Control unit (cdm_ctrl)
==========================

1. Design
=========

``cdm_ctrl`` is the APB4 slave of the block. It holds the registers and the
position lists, reaches the table banks in other units over the configuration
bus, runs the lock state machine and the statistics window, and raises the
interrupt. What it shows at
the top-level ports is specified in the interface specification. This
document describes the unit's own ports and structure for the integrator and
for the unit tests.

The unit is split into the sub-modules below.

.. table:: Sub-modules

   ====================  ==============================================================
   Module                Function
   ====================  ==============================================================
   ``cdm_ctrl_apb``      APB4 protocol, address decode, bank requests with
                         read-modify-write, bank watchdog
   ``cdm_ctrl_regs``     Configuration words, field checks, read mux, control register
   ``cdm_ctrl_pos``      Continual-pilot and TPS position lists in flops, three read
                         ports
   ``cdm_ctrl_lock``     Lock state machine, step timeouts, flush and start commands
   ``cdm_ctrl_irq``      Interrupt raw bits, enables and the registered ``o_irq``
   ``cdm_ctrl_stats``    Statistics window over the decoder's running counters
   ``cdm_ctrl_gain``     ``GAIN_HOLD``, the gain hold after FILL and ``GAIN_CHANGES``
   ``cdm_ctrl_pkg``      Register offsets, lock states, address map constants
   ====================  ==============================================================

The file list is ``rtl/ctrl/files.f``. It needs ``cdm_pkg`` compiled first.

2. Ports
========

The unit has the ports below besides ``i_clk`` and ``i_rst_n``. It has no
``i_flush``, because it generates the flush.

.. table:: Ports

   ===============  ===  ========================  ================================================
   Port             Dir  Type                      Function and timing
   ===============  ===  ========================  ================================================
   i_psel           in   logic                     APB4 slave, straight from the top-level ports
   i_penable        in   logic
   i_pwrite         in   logic
   i_paddr          in   [17:0]
   i_pwdata         in   [31:0]
   i_pstrb          in   [3:0]
   i_pprot          in   [2:0]                     Ignored
   o_pready         out  logic                     Registered
   o_prdata         out  [31:0]                    Registered, 0 outside a read completion
   o_pslverr        out  logic                     Registered
   o_cfg            out  ``cfg_t``                 Register fields, changes the clock after the
                                                   completing cycle of a write
   o_flush          out  logic                     Datapath flush, one clock for a retune, a
                                                   restart or acquisition disabled, held while
                                                   soft reset is 1
   o_agc_restart    out  logic                     High with ``o_flush`` in the flush clocks of
                                                   a restart through AGC, a soft reset and
                                                   acquisition disabled, low in a retune or
                                                   mode-change flush
   o_acq_start      out  logic                     One clock, the first clock of CP_SEARCH, or
                                                   the first clock after the flush when
                                                   CP_SEARCH is entered with one
   o_int_start      out  logic                     One clock, the first clock of INT_SEARCH
   o_int_search     out  logic                     High for the whole of INT_SEARCH
   o_lock           out  logic                     High exactly in LOCKED
   o_irq            out  logic                     Registered level interrupt
   o_carrier_arm    out  logic                     One clock, the clock after a ``MEAS_CMD``
                                                   write of ``carrier_arm`` 1
   o_capture_start  out  logic                     One clock, the clock after a ``MEAS_CMD``
                                                   write of ``capture_start`` 1
   i_symbol_tick    in   logic                     One clock per FFT window, counts timeouts
   o_gain_hold      out  logic                     High in SYNC and LOCKED, holds the front-end
                                                   gains
   o_bb_band        out  [7:0]                     ``GAIN_HOLD.bb_band``
   o_bb_hyst        out  [7:0]                     ``GAIN_HOLD.bb_hyst``
   o_tuner_band     out  [7:0]                     ``GAIN_HOLD.tuner_band``
   i_gain_step      in   logic                     Held in-band step, counted in
                                                   ``GAIN_CHANGES.in_band`` while held
   i_tuner_step     in   logic                     Tuner word change after FILL, counted in
                                                   ``GAIN_CHANGES.tuner`` while held
   o_cfg_req        out  ``cfg_req_t``             Table request, broadcast to every bank
   i_sdm_cfg_rsp    in   ``cfg_rsp_t``             Answer of the ``cdm_sdm`` bank
   i_chest_cfg_rsp  in   ``cfg_rsp_t``             Answer of the ``cdm_chest`` bank
   i_eqm_cfg_rsp    in   ``cfg_rsp_t``             Answer of the ``cdm_eqm`` banks
   i_pos_req        in   ``pos_rd_req_t`` [3]      Position list reads, one per port and clock
   o_pos_data       out  ``pos_rd_data_t`` [3]     Entry, one clock after its request
   i_fe_status      in   ``fe_status_t``           Unit status, read through the registers
   i_acq_status     in   ``acq_status_t``
   i_fft_status     in   ``fft_status_t``
   i_chest_status   in   ``chest_status_t``
   i_sdm_status     in   ``sdm_status_t``
   i_vit_status     in   ``vit_status_t``
   i_outer_status   in   ``outer_status_t``
   i_tps_status     in   ``tps_status_t``          Also frame sync and phase mismatch for the lock
   i_trk_status     in   ``trk_status_t``          Also the loop lock detectors for the lock
   i_meas_status    in   ``meas_status_t``
   ===============  ===  ========================  ================================================

The read ports are indexed by ``pos_port_e`` (FFT, channel estimator
continual pilots, channel estimator TPS). An index past the length of the
selected list reads 0. Every field of ``o_cfg`` goes to the unit input of the
same name (``i_<field>``). ``o_int_search`` drives the FFT's widened pre-pass
and ``o_int_start`` the acquisition's integer search start. ``i_symbol_tick``
is the first beat of each FFT window from the window generator.

3. APB slave
============

A transfer is taken in the first clock in which ``i_psel`` is high and the
slave is idle. That is normally the setup cycle, and after a reset it can be
an access cycle that the master held through the reset. In that clock the
decoder classifies the address, the register file and the position lists
return their read data and the legality of a write combinationally, and the
results are registered. ``o_pready`` is therefore high in the next clock, the
first access cycle, with no wait state. The write is applied at the end of
that completing cycle, with the address, data and strobes captured at the
start. Between the two clocks no other writer can change a read-write field,
so the legality check of the first clock still holds.

A bank access issues ``o_cfg_req`` from the first access cycle and holds it
until the selected bank answers ready. The answer of the unit that owns the
table id is used and the others are ignored. ``TABLE_INTERP`` belongs to
``cdm_chest``, ``TABLE_CARRIER_MER`` and ``TABLE_CAPTURE`` to ``cdm_eqm``, the
other ids to ``cdm_sdm``. The two ``cdm_eqm`` tables are read only, so a write
to them answers PSLVERR in the first clock and issues no request. A write with some strobes low
reads the word first, merges the written lanes and then writes, so it takes
two bank cycles. A write with every strobe low issues no request. If a bank
has not answered 64 clocks after the request, the request is dropped and the
transfer ends with PSLVERR. The bound of 16 clocks is checked by an assertion,
so the watchdog only acts for a bank that is faulty or not connected.

4. Registers
============

The read-write fields live in 34 configuration words. Each word has a mask of
its defined bits and a reset value, which are typed into ``cdm_ctrl_regs``
from the register description of the interface specification. A write merges
the strobed lanes into the word and masks it, after the field checks have
passed. Status registers are read straight from the status inputs, so a read
returns the status of the setup cycle.

``CTRL`` is held apart. The lock state machine takes the values that ``CTRL``
will hold after the present clock (``soft_reset`` and ``acq_enable`` with
this clock's write applied) and the retune bit of a write completing in this
clock. A control write therefore moves the state and raises the flush from
the next clock, as the interface specification states.

``include/cdm_regs.h`` and ``dv/tb/cdm_regs_pkg.sv`` are generated by
``scripts/regmap.py`` from the same register description. ``python3
scripts/regmap.py --check`` reports whether they are up to date, and
``--rst`` prints the register tables and the illegal-value table of the
specification. The field checks of ``cdm_ctrl_regs`` are written by hand from
that table.

5. Position lists
=================

The four lists (45, 177, 17 and 68 entries of 13 bits) are one array of 307
entries with a reset. Every entry compares its own constant list and index
with the request, so a read needs no adder and no index leaves the array. An
index past its list reads 0. Each read port registers its entry. A write from APB
lands at the end of its completing cycle, so a request in that cycle still
returns the old entry.

6. Lock state machine
=====================

The states, transitions and priorities are those of the interface
specification (section Lock state machine). The implementation adds the
following details.

* The step timer has two counters. A clock counter runs in AGC and
  CP_SEARCH and gives a tick every ``TICK_CLOCKS`` clocks, and restarts on
  every change of state and on every flush. A tick counter counts ticks and
  saturates at 65,535. It restarts on every flush and every change of state
  except while a relock flag is set. The flag is set by a transition from
  FILL, SYNC or LOCKED to an earlier step and stays set while the state is
  LOOP, FILL or SYNC without a flush, so it clears on entering LOCKED and on
  any restart. A transition that sets the flag from SYNC clears the tick
  counter, so the relock counts from the dropout as it does from LOCKED. One
  that sets it from FILL keeps the count, and so does every later return
  while the flag is set.
* A retune and a mode change enter CP_SEARCH with a flush but without
  ``o_agc_restart``. The correlator's start waits for the clock after the
  flush, because the flush would clear a start given with it.
* A guard counter is loaded with 4 in every flush clock and counts down after
  it. While the flush or the guard is active no transition is taken on unit
  status. Every unit must therefore return its status to its reset value
  within 4 clocks of the end of a flush.
* ``mode_change`` is taken as a pulse or a level. It restarts acquisition
  from CP_SEARCH only while ``auto_mode`` is 1 and the state is INT_SEARCH or
  later.
* SYNC waits for the ``delivering`` flag of the outer decoder status, not
  for its ``sync`` flag, and LOCKED returns to SYNC when ``delivering``
  falls. The flag follows ``sync`` down in the same clock, so a loss of outer
  sync leaves LOCKED as it did before. The outer decoder keeps both flags
  through a move to another phase (outer decoder datasheet, section 3.3), so
  LOCKED is kept while it finds the new phase of a stream that slipped.
* A move of the pilot phase in place (channel estimator datasheet, section
  4.2) is not a loss of the phase, because ``pilot_phase_ok`` stays set and
  ``pilot_phase_fail`` stays clear. The estimator restarts its history at the
  move, so ``est_valid`` is low for seven symbols and LOCKED goes to FILL
  with ``o_lock`` low, then returns through SYNC once ``est_valid`` is back
  and the outer decoder is delivering. No flush and no restart mark is given,
  so the loops, the TPS frame position and the outer decoder's phase and
  deinterleaver contents are kept. Note that a kept frame position then
  disagrees with the moved phase, so while TPS frame sync is held the
  mismatch that follows is taken as a loss of the phase, as below.
* A phase mismatch with frame sync held counts as a loss of the pilot phase.
  A relock flushes neither the estimator's phase decision nor the TPS frame
  position, so a mismatch that lasts holds LOOP until ``TO_LOOP`` restarts
  acquisition, whose flush clears both. A relock puts no restart mark on the
  decoded stream either, so the outer decoder keeps its phase and
  deinterleaver contents through it and moves to the new phase once the
  decoded bits are right again.
* The loop, phase, frame and fit conditions are decoded from the status
  inputs and ``LOCK_CFG`` in the same clock. ``i_loop_lock`` carries
  ``tim_lock``, ``sam_lock`` and ``car_lock`` (bits 2 to 0), ``i_tim_fit``
  carries ``tim_fit``, and a bit counts only where ``loop_wait`` selects it.
  LOOP waits for all three detectors, the relocks from FILL, SYNC and LOCKED
  look at bits 0 and 1 only, and the fit reaches ``o_lock`` alone.
* ``i_reacquiring`` carries ``reacquiring`` of the tracking status. While it
  is set, SYNC does not enter LOCKED. It has no effect in LOCKED.
* ``o_lock`` is a register of its own, loaded with LOCKED as the next state
  and the fit condition. The lock events for the interrupts are decoded from
  its next value, so ``IRQ_RAW`` and ``o_irq`` change in the same clock as
  ``o_lock``.

7. Interrupts
=============

The eight sources set their raw bits, and a W1C clear in the same clock
loses against a new event. ``o_irq`` is registered from the next raw and
enable values, so it follows an event, a clear or an enable write by one
clock. ``stat_done`` is the statistics window end, taken in the clock in
which the window's counts are registered.

8. Statistics window
====================

``cdm_ctrl_stats`` keeps one base value per source counter and a count of FFT
window starts. At the window end it registers the seven differences between
the present counter values and the bases, in one clock, and loads the bases
with the present values. During a flush and the 4 guard clocks after it the
bases follow the counters and the start count stays 0, because the units
return their counters to 0 somewhere in that time. Each difference is one
32-bit subtraction in its own register stage. The sources are the re-encoder
running totals ``total_errors`` and ``total_bits`` and the outer decoder
counters, all of which wrap, so the differences are taken modulo 2^32.

9. Size
=======

A generic synthesis of the unit alone (no cell library) gives about 4,700
flops, of which 3,991 hold the position lists, and about 43,700 generic
gates. Most of the gates are the four 307-entry read selectors of the
position lists (APB and three unit ports). The lists stay in flops because
they hold fewer than 4,096 bits.

10. Assertions
==============

Each sub-module ends with concurrent assertions, which are listed below.

.. table:: Assertions

   ====================  ===================================================================
   Module                Property
   ====================  ===================================================================
   ``cdm_ctrl_apb``      PSEL held until PREADY, address, control and data stable in the
                         setup and wait cycles, setup followed by access, PREADY only in
                         an access cycle, bank request stable until ready, ready within
                         16 clocks, PSLVERR only with PREADY and zero data
   ``cdm_ctrl_regs``     No illegal value ever held in a field, no write with an illegal
                         value reaches a word
   ``cdm_ctrl_pos``      No write past the end of a list
   ``cdm_ctrl_lock``     State known, ``o_lock`` only in LOCKED, LOCKED entered only from
                         SYNC and with the outer decoder delivering, soft reset gives IDLE with flush, flush only in IDLE, AGC or
                         CP_SEARCH, ``o_agc_restart`` only with a flush into IDLE or AGC,
                         no correlator start during a flush, relock flag only in LOOP,
                         FILL and SYNC, ``o_int_start`` only in INT_SEARCH, LOCKED left
                         the clock after a selected carrier or sampling detector falls,
                         ``o_lock`` low the clock after the fit is lost and high the clock
                         after LOCKED is kept or entered with the fit held, no relock from
                         FILL or later without a lost carrier or sampling loop, phase,
                         estimate or output
   ``cdm_ctrl_irq``      ``o_irq`` equal to the OR of raw and enable, no event lost
   ``cdm_ctrl_stats``    No window end during a flush or its guard, counts change only at
                         a window end
   ``cdm_ctrl_gain``     Gain change counts never fall, no bit held outside the
                         ``GAIN_HOLD`` fields
   ``cdm_ctrl``          Control outputs known after reset
   ====================  ===================================================================

11. Verification
================

Two unit tests drive the unit alone. They take their expected values from the
interface specification through ``cdm_regs_pkg`` and their own models, never
from the RTL.

.. table:: Unit tests

   =============  ======================================================================
   Test           Checks
   =============  ======================================================================
   ``ctrl_regs``  Transfer in the first clock after reset and a transfer held through
                  a reset, reset values of every register, every illegal value with
                  and without its lane strobed, unmapped offsets, windows and table
                  ends, then 6,000 random transfers over every target against a shadow
                  model: read data, PSLVERR, wait states per bank cycle, partial and
                  empty strobes, ``o_cfg`` field by field in every clock, position
                  read ports in every clock, ``o_flush`` in every clock, W1C against
                  a new event in the same clock, a silent bank, a reset while the
                  master waits on a bank. Two bank models hold ready low for a random
                  0 to 15 clocks.
   ``ctrl_lock``  A model of the lock state machine from the specification, compared
                  in every clock (state, flush, AGC restart, lock, start pulses,
                  integer search, interrupt): a directed walk through every step,
                  relock from SYNC and LOCKED to each earlier step, W1C of
                  lock_gained in the clock it is raised, retune, mode change, soft
                  reset and disable from LOCKED, a timeout in every step, a loop
                  lock detector that keeps dropping out after lock until the relock
                  count restarts acquisition, a dropout after SYNC has counted past
                  ``TO_LOOP`` that must relock without a restart and a second one
                  that must restart on the count kept from the first, then 400,000 clocks of random status and
                  random firmware writes with a reset in the middle. LOOP is held
                  while a selected loop lock detector is low, SYNC while frame sync
                  is missing with ``need_frame`` 1, and each carrier or sampling loss
                  and each frame loss returns to its step. A fit walk drops
                  ``tim_lock`` and ``tim_fit`` in FILL and SYNC without a relock,
                  enters LOCKED with ``o_lock`` low, checks ``o_lock``, the state and
                  the raw lock interrupts one clock after each fall and rise of the
                  fit, lets ``tim_lock`` fall in LOCKED with no effect, clears
                  ``loop_wait`` bit 2, runs 3,000 clocks of random fit, timing lock,
                  estimate and outer sync against the model, and holds a misfit in
                  LOCKED for 20 mean tick periods without a restart until outer sync
                  falls and ``TO_SYNC`` restarts acquisition. At least 5 falls and 5
                  rises of ``o_lock`` on the fit in LOCKED and 5 entries of LOCKED
                  with the fit lost must have been seen.
                  Every transition of the specification's table must have been seen,
                  including returns to LOOP on a loop loss and on a phase mismatch and
                  to SYNC on a frame loss, retunes and mode changes into CP_SEARCH,
                  and at least 5 timeouts during a relock. A model of the statistics window checks
                  every ``STAT_*`` read and the ``stat_done`` interrupt against
                  running totals that grow at random and return to 0 in a flush.
   =============  ======================================================================

The results below were measured with ``make test TESTS=ctrl_``, seed 1.

.. table:: Measured results

   ========================================  =============  ==========================================
   Figure                                    Test           Result
   ========================================  =============  ==========================================
   APB transfers, bank transfers, partial    ``ctrl_regs``  6,974, 1,423, 177, 1,546
   writes, PSLVERR answers
   Longest wait, silent bank                 ``ctrl_regs``  64 clocks
   Lock model mismatches over 411,097        ``ctrl_lock``  0, with 3,184 restarts
   clocks
   Relocks, of them begun in SYNC, and       ``ctrl_lock``  103, 30, 57
   timeouts taken during a relock
   Clocks from lock to the restart of the    ``ctrl_lock``  376 (TO_LOOP and TO_FILL 6, a tick
   relock walk                                              every 37 clocks on average)
   Clocks from the second dropout of the     ``ctrl_lock``  84, no restart after the first
   SYNC relock walk to its restart
   Falls and rises of ``o_lock`` on the fit  ``ctrl_lock``  26, 27, 6
   in LOCKED, entries of LOCKED with the
   fit lost
   Clocks from the loss of outer sync to     ``ctrl_lock``  150 (TO_SYNC 5)
   the restart after a long misfit
   Statistics windows, all with counts,      ``ctrl_lock``  288, 370
   and ``STAT_*`` reads checked
   Seeds run, each also from a random        both           1 for ``ctrl_lock`` since the relock from
   start state of ``cdm_ctrl``                              SYNC counts afresh, 1, 2, 3, 4, 7 before,
                                                            all pass
   Line and branch coverage of ``rtl/ctrl``  both           606 of 607 lines, 245 of 246 branches
   (``make coverage``), before the relock                   (the unreachable case default of the lock
   from SYNC counted afresh                                 state machine)
   ========================================  =============  ==========================================
