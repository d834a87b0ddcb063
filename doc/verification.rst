==================================
Chertsey-DEMOD Verification Plan
==================================

1. Approach
===========

Every unit has a self-checking unit test, and the hardest units (FFT,
channel estimator, Viterbi, Reed-Solomon) have testbenches of their own.
Expected values come from NumPy, SciPy or reedsolo code written from the
specification, never from the design. The top-level testbench is written from
``doc/interface.rst`` and the top's ports only. It contains an OFDM
transmitter written from the reference chapter and the loaded tables, a
channel, the ADC and tuner, a firmware model on APB and a packet sink with
random backpressure. The reference model in ``dv/model`` is a NumPy and SciPy
floating-point receiver with a bit-true outer decoder. It reads the ADC
samples that the testbench writes, so both see the same seeds. Its outer
decoder follows the sync rules of ``OUTER_CFG`` (lock after ``sync_confirm``
sync bytes, loss after ``sync_miss`` misses, output from the first group
start after the Forney fill once the packet counter is confirmed), with the
reset values unless the capture's sidecar names others. Its channel estimate
follows the channel estimator datasheet, with linear time interpolation over
four symbols and then the 16-tap interpolator of the team's coefficient
sets, chosen by the reset thresholds and centred on the model's own extent,
so its equalized cells carry the same estimate noise as the block's.

When a capture has a sampling offset or a carrier drift, the model tracks it
symbol by symbol with three loops on the continual pilots. A carrier PI loop
takes the common phase turn between symbols, a sampling PI loop the phase
slope over the carrier index, and a proportional timing loop the slope
against the first tracked symbol, which moves the window. Windows are cut by
a Kaiser-windowed sinc at fractional positions. ``make test-model`` checks
them on 72 symbols with a drift of 0.002 spacing a symbol from 2.3 spacings,
a 40 ppm sampling offset and 30 dB C/N: every packet is right, the carrier
error stays under 0.02 spacing and the window step within 5·10^-6 of the
offset.

Where the specification and the RTL disagree, the specification decides which
one is fixed.

2. Running the Tests
====================

``make test`` runs every unit test, a folder under ``dv/unit`` that holds a
``test.f`` and is built on its own, and every top-level test, a folder under
``dv/top`` that holds a ``test.svh``. The top-level tests share one build of
the top-level testbench and are chosen at run time by ``+test=<name>``
(``doc/testbench.rst``, section 6). Independent runs go side by side, ``JOBS``
at a time. A test passes when its optional ``gen.py`` exits with 0, the
simulation exits with 0 and prints ``TEST PASSED``, and its optional
``check.py`` exits with 0. Each testbench has a cycle watchdog, and each step
is also stopped after ``TEST_TIMEOUT`` seconds of wall time (1800 by
default). A test that can't run, crashes or times out has failed. Tests listed in
``dv/known_failures.txt`` still run, and their failures are reported as known
(see the known issues). The run ends with the line ``N passed, N failed``.
The tests start longest first, by the wall times of ``dv/test_times.txt``,
which ``make test RECORD_TIMES=1`` rewrites from the run logs.

The same testbenches compile in Verilator, which measures line and branch
coverage in ``make coverage``, the last step of ``make ci``.

3. Test Inputs
==============

The table sets in ``dv/tests/cases`` are the team's own and are never the
standard's. They meet the reference chapter's constraints, which the model's
table check enforces before use.

.. table:: Table sets

   ==================  ========================================================
   File                Content
   ==================  ========================================================
   cp_2k.hex           45 continual pilots, 12/11/11/11 on k ≡ 0, 3, 6, 9 mod 12
   cp_8k.hex           177 continual pilots, 45/44/44/44 on the same classes
   tps_2k.hex          17 TPS carriers, none a multiple of 3
   tps_8k.hex          68 TPS carriers, none a multiple of 3
   hq_2k.hex           H(q) for 1512 data cells
   hq_8k.hex           H(q) for 6048 data cells
   perm_*.hex          Bit permutations for 126-cell blocks, one per constellation
   seeds.hex           Pilot seed, energy-dispersal seed, TPS sync word
   tps_layout.txt      TPS fields in s1 to s67 and the parity generator, written
                       by gen_tps_layout.py
   bad_cp_2k.hex       A deliberately bad continual-pilot set for the check
   ==================  ========================================================

4. Test Plan
============

The table lists each planned test, what it checks and the rule or finding it
covers. Tests of units not in this release are kept in the plan.

.. table:: Planned tests

   =============================  ===================================================================  ===================
   Test                           Checks                                                               Covers
   =============================  ===================================================================  ===================
   common_fifo, common_ram        FIFO against a queue with random flush; RAMs against arrays          Common blocks
   ctrl_regs                      Reset values, access, strobes, PSLVERR, wait states, first cycle     Registers
                                  after reset, random accesses against a shadow model
   ctrl_lock                      Every lock transition, timeouts, relock without flush, retune        Lock state machine
   reset_unknown                  Whole block from unknown state: control outputs known and every      Reset
                                  port at its reset value from the first reset edge, register reset
                                  values, position lists, bank and error answers, then control
                                  outputs known through acquisition on a 2K OFDM signal at the AGC
                                  target, and LOCK_STATE past AGC at the end. The same bench runs on
                                  the synthesized netlist (make netlist-reset)
   fe_*                           Stage noise and images against the numeric budget at every           R7, S5
                                  bandwidth and ±100 ppm, DC offset at 5 MHz, AGC step, NCO SFDR
   acq_*                          Coarse timing within ±Nu/24, echo at the guard length, plateau        R3, R10, S2
                                  across the period boundary, half-spacing offset, integer search
   fft_*                          SQNR against a floating-point FFT, back-to-back symbols,              R11
                                  pre-pass length, overrun
   trk_*                          Window placement, single-symbol phase step, window ramp               R5, S4
   inner_ppm                      Front end, acquisition and window generator at ±100 ppm, 8K guard     R7
                                  1/32, no sample lost, window lengths and spacing
   chest_*                        Estimation error on static echoes up to 0.9 Ng, pilot phase with     R9
                                  a 0 dB echo at Ng, delay and valid flag
   eqm_*                          Equalizer arithmetic, CSI                                            Numeric budget
   sdm_*                          Deinterleaving, soft metrics within one LSB, erased symbols           R4
   vit_*                          BER against an independent decoder, throughput at 64-QAM 7/8          Throughput
   outer_*, rs_*                  RS against reedsolo, FIFO under backpressure and overflow, group      R6, S1
                                  phases, errors on the 0xB8 byte, restart on a sequence break
   formal_*                       The proved properties of doc/formal.rst as concurrent assertions      Proofs
   make test-model                Table checks, transmitter to receiver loopback in the model           R4
   tx_model_loopback              The testbench transmitter's captures decoded by the reference model   Testbench
   tb_checkers                    The testbench checkers against hand-worked cases and planted faults   Testbench
   tb_bad_tables                  The testbench's table checks pass the team's sets and reject          R4
                                  bad_cp_2k.hex
   tb_lock_invariant              The lock invariant checker on a locked DUT, handed wrong offsets,     Testbench
                                  an uncovered loop, a raised threshold and no offset at all
   top_2k_qpsk, _awgn, _echo      2K QPSK 1/2 guard 1/4 at 8 MHz, noiseless, 10 dB AWGN and a static    Main path
                                  echo, random backpressure, soft metrics against the recursion
   top_2k_hard_reset,             Hard and soft reset in mid-traffic, an APB access and a stream        Resets
   top_2k_soft_reset              transfer in the first cycle after each, random start state
   top_2k_guard_*,                2K and 8K at every guard, every packet correct and in order           Modes
   top_8k_guard_*
   top_2k_16qam_*,                16-QAM and 64-QAM at rates 2/3 to 7/8, every packet correct           Modes
   top_2k_64qam_*
   top_2k_5mhz, _6mhz, _7mhz      5, 6 and 7 MHz channels, every packet correct                         Modes
   top_2k_agc_step                Received level step of 6 dB in mid-symbol while locked, both ways     Corner case
   top_2k_lock_wait               Lock waiting for the three loop locks and TPS frame sync, then a     Lock states
                                  carrier offset step that drops the carrier lock, relock from LOOP
   top_2k_fifo_overflow           Sink stalls that overflow the packet FIFO, whole packets dropped      R6
                                  and counted, every delivered packet correct
   top_2k_reset_apb               An APB read or write in the first cycle after power-on reset, a       Registers
                                  hard reset and a soft reset
   top_random                     Mode, guard, constellation, rate and bandwidth drawn on fixed seeds   Modes
   top_2k_need_frame              SYNC waiting for TPS frame sync under the reset TO_SYNC, no restart   Lock states
   top_2k_tps, top_8k_tps         Every latched TPS frame read by firmware, parity and all 67 bits      TPS and frame
                                  against the frames sent, superframe boundary, frame sync time
   top_2k_mer                     MER_AVERAGE against the reference model at five C/N steps             MER readout
   top_2k_sensitivity             Post-Viterbi BER at five C/N steps, at the decoder boundary and in    Sensitivity
                                  the reference model on the same capture, crossings of 2·10^-4
                                  within 0.3 dB (section 4.3)
   top_2k_64qam_echo,             Implementation MER at the equalizer, 0 dB echo at 0.9 Ng, readout     R3
   top_8k_64qam_echo              against the monitor
   top_2k_budget_echo, _flat,     Error power at each unit boundary against an ideal, 64-QAM, 0 dB      Numeric budget
   _held, top_8k_budget_held      echo at 0.9 Ng and flat channel, AGC held after lock
   top_2k_chest_noise             Channel estimate error in AWGN against the reference model's          Numeric budget
   top_8k_tps_echo                TPS bits through the 8K echo above                                    TPS and frame
   top_2k_fade                    34 symbols lost without a flush in 2K 64-QAM 2/3, relock              S1
   top_2k_signal_loss             Noise only, lock_lost, timeouts restart acquisition, relock           Lock state machine
   top_2k_tps_acq                 Constellation and rate programmed from TPS, time to first packet      TPS and frame
   top_5mhz_carrier_mer           Per-carrier MER, not-measured carriers, no scattered-pilot comb,      MER readout, S5
                                  the ADC DC carrier at 5 MHz
   top_2k_capture                 Capture kinds against the boundary streams                            Capture
   top_2k_retune,                 Retune to 8K 16-QAM under traffic, auto-mode change of mode and       Retune, auto mode
   top_2k_auto_mode               guard without a retune
   top_2k_acq_*                   First correct packet within 140 symbols at +8.4, −8.4, +0.5 and       R12
                                  −7.5 spacings, each at guards 1/4 and 1/32 detected and at +50
                                  and −50 ppm, several start phases
   top_2k_drift, top_8k_ppm_*     Tuner drift, 8K guard 1/32 at ±100 ppm, lock held                    Tracking
   Every top-level test           The lock invariant of the interface specification, section 8.6,      Lock invariant
                                  against the channel's true offsets
   top_2k_echo_guard, top_2k_r1   0 dB echo at the guard length, paths at 40 and 501 samples            Corner cases, R1
   top_2k_rayleigh_*,             Rayleigh paths at 100 Hz and at 1/(2·Ds·Ts), phase noise              Doppler, phase
   top_2k_phase_noise                                                                                   noise
   top_2k_window_lower            STAT_CFG.symbols and MER_CFG.avg_log2 lowered below the count        Design review
                                  reached, window ends at once, next window of the new length
   top_2k_flush_status            Every status and counter register at its reset value inside a held   Resets
                                  soft reset, statistics and restart count kept, relock
   top_2k_carrier_length          Per-carrier length raised while a measurement runs, result after     MER readout
                                  the length taken at its start, carriers marked, re-arm discards
   top_2k_stats_retune            Retune three symbols into a statistics window, window discarded,     Design review
                                  next stat_done at the eighth window start, STAT_* kept until then
   top_2k_cover_carrier           loop_wait raised to cover an unlocked carrier loop while locked,     Lock states
                                  LOOP from the next cycle, relock without a flush
   top_2k_frame_timeout           need_frame set while locked without frame sync, SYNC at once,        Lock states
                                  restart on the TO_SYNC-th window after the fall of o_lock, relock
   top_8k_carrier_step            8K guard 1/32, carrier step of 2.3 times the residual of the reset   Lock invariant
                                  threshold while locked, o_lock falls within 5.1 periods, relock
   top_2k_relock_timeout          Relock from SYNC into LOOP with the count above TO_LOOP, restart     Lock states
                                  on the first window tick, then lock
   =============================  ===================================================================  ===================

4.1 Doppler at the grid bound
-----------------------------

At 1/(2·Ds·Ts) the pilot history samples each carrier exactly at the Nyquist
rate of its fastest Doppler component, so the channel estimate cannot follow
the channel and the specification sets no lock, packet or BER figure there.
Lock must hold only at 100 Hz. ``top_2k_rayleigh_nyquist`` therefore reports
lock, BER and flagged packets and no longer fails when lock does not come.
It asserts three rules that still hold at the bound:

* Every delivered packet is correct or flagged and in order. A gap is allowed
  only at a fall of ``o_lock``, a decoder restart (a sequence break, section
  8.5 of the interface description) and a loss of outer sync
  (``OUTER_STATUS.sync``), three symbols after the event, when the packets
  decoded before it have left and the outer decoder has not yet refilled.
* Every period of ``o_lock`` high delivers at least floor(r·L) − 2 packets,
  where L is the period in symbols and r the codeword rate (1.85 a symbol in
  2K 16-QAM 1/2), because a reported lock claims that the stream runs. The
  two packets allow for the codewords cut by the ends of the period.
* At least 12 packets, correct or flagged, emerge in the 150 symbols after
  reset, so that the chain is shown to deliver at the bound.

4.2 Statistics and MER readout
------------------------------

``top_2k_stats`` takes its expected counts from the reference model and
reedsolo, and the MER tests compare ``MER_AVERAGE`` with the reference
receiver's MER over the same symbols of the same capture. The rules and the
freedom left by the specification are given in the testbench description
(sections 4.1 and 4.2). The MER figures of section 7 were measured with
``MER_CFG.decision_corr`` 1 and every ``MER_CORR`` field 0, the settings that
the equalizer datasheet recommends (section 6.4). The readout follows the
block's own equalized cells within 0.06 dB, and the gap to the model lies in
the cells themselves.

4.3 Sensitivity
---------------

``top_2k_sensitivity`` measures the sensitivity target in 2K 64-QAM rate 2/3
at guard 1/4 and 8 MHz. The block locks at 30 dB C/N, and the AWGN stage then
steps to 17.8, 17.4, 17.0, 16.6 and 16.2 dB with its noise sequence kept.
Each point counts 48 whole transmitted symbols that carry its noise alone,
290,304 information bits, which hold about 58 errors at a BER of 2·10^-4.
The four symbols after a step and the three before the next are left out,
because their channel estimates take pilots from the other level.

The block's errors are counted on every information bit of those symbols by
the decoded-bit checker on the Viterbi output nets (``dec_valid``, ``dec``,
architecture description, section 5.1), and a point fails unless every bit
was checked. ``check.py`` decodes the same ADC capture with the reference
receiver and counts its errors on the same symbols. For each curve,
log10(BER) is interpolated linearly in C/N between the highest point at or
above 2·10^-4 and the point above it, and a point without errors counts as
half an error. The test passes when both crossings lie inside the points and
are within 0.3 dB of each other. It fails when a point is missing. The
model's own soft metrics are the demapper's 5-bit values, so ``check.py``
also reports, without a limit, the model's crossing with the metrics taken
before rounding and saturation. The scoreboard checks every packet as in the
other tests, and flagged packets are allowed. The run covers about 330
symbols and takes about five minutes in the simulator and about a minute and
a half in ``check.py``, which runs the model twice.

5. Cover Points
===============

The cover points below are collected by the top-level testbench, as the
covergroups of ``cdm_cover_pkg`` and the cover properties of
``cdm_tb_cover``. ``make coverage`` reports the hit count of every bin
(``doc/coverage.rst``). A bin that no test reaches stays in the report with a
count of 0.

.. table:: Cover points

   ===========================  ==============================================================  ==============================================
   Cover point                  Bins                                                            Collected as
   ===========================  ==============================================================  ==============================================
   Mode and guard               2K and 8K crossed with the four guards                          ``cg_mode_guard``, once per correct packet
   Constellation and rate       Three constellations crossed with five rates                    ``cg_constellation_rate``, once per correct
                                                                                                packet
   Bandwidth                    5, 6, 7 and 8 MHz, each at −100, 0 and +100 ppm                 ``cg_bandwidth_offset``, once per correct
                                                                                                packet, at the transmitter's sampling offset
   APB access                   Read and write to every register, table access with 0 and       ``cg_apb_register`` (entry i is register i of
                                15 wait states, PSLVERR for each cause                          the map in offset order), ``cg_apb_table_waits``
                                                                                                and ``cg_apb_error``, once per completed access
   Lock state                   Every state entered, every timeout, relock and retune           ``cg_lock_state`` and ``cg_lock_event``, from
                                                                                                ``LOCK_STATE`` reads every quarter symbol. A
                                                                                                restart is binned by the state it left.
   FFT overrun                  A dropped symbol, and a symbol after it with seq_break          ``cg_fft_overrun`` (``FFT_OVERRUN`` at the end
                                                                                                of a test) and ``c_fft_seq_break`` (rotated
                                                                                                carriers, not the first symbol after a flush)
   Erased symbol                A symbol with the wrong data-cell count                         ``cg_erased_symbol``, ``SDM_ERASED`` at the end
                                                                                                of a test
   RS decoding                  0 to 8 corrected bytes, uncorrectable packet                    ``cg_rs_decoding``, once per codeword, from the
                                                                                                wrong bytes of the decoded bits against the
                                                                                                transmitter
   Outer sync                   Lock at each of the 8 group phases, loss, restart on a break    ``cg_outer_sync`` (group phase of the first
                                                                                                whole codeword in the decoded bits after each
                                                                                                restart, where the search begins), and the
                                                                                                ``sync_loss`` bin of ``cg_lock_event``
   Packet FIFO                  Empty, full, drop of a whole packet, flush during a packet      ``cg_packet_fifo``. Empty is a locked stream
                                                                                                idle for 64 cycles after a packet, full is 16
                                                                                                packets leaving after a stall before a gap.
   AXI4-Stream                  tready low on the first, a middle and the last byte             ``c_tready_low_first``, ``_middle``, ``_last``
   Per-carrier MER              Data, scattered-pilot and continual-pilot carriers (normalized  ``cg_carrier_mer``, once per carrier that
                                by each carrier's own data-cell count)                          top_5mhz_carrier_mer reads from the window
   ===========================  ==============================================================  ==============================================

6. Mutants
==========

The mutants are deliberate test bugs. Each is a one-line fault applied to a
copy of one RTL file in the build folder, never to the product.
``scripts/mutants.py draw`` drew 30 lines once with shuf across every unit,
half of them control logic (the control unit, and lines that assign state,
counters, valid, ready, first, last or flush signals), and picked each fault
from a fixed list of operators (comparison, logic, arithmetic, shift and
constant flips, applied right of the assignment). The table
``dv/mutants/table.csv`` holds the old text, the new text and the test that
catches each fault. It was committed before any run, and later draws only
add rows. Rows 31 and 32 were drawn the same way for the TPS decoder when it
landed.

``make mutants`` builds each copy, runs its test and counts a kill only when
the test fails after the copy has built. A row whose waiver column names an
equivalence job (``eqy: dv/mutants/eqy/<id>.eqy``) is instead proved
equivalent to the product, and passes only if the proof does. At most two
rows may be waived with a written reason.

.. table:: Mutant results (make mutants)

   ==============================  ========
   Outcome                         Rows
   ==============================  ========
   Killed by a test                17
   Proved equivalent               14
   Waived with a reason            1
   Surviving                       0
   ==============================  ========

7. Feature Test Results
=======================

The figures below were measured with the tests of the TPS, measurement,
relock and tracking work by ``make test`` in a clean clone, with every unit
merged, unless the table says otherwise.

.. table:: Measured figures

   ==================================================  ===================  ============  =======================
   Figure                                              Measured             Limit         Test
   ==================================================  ===================  ============  =======================
   MER readout minus the reference model, 2K 64-QAM    −0.01, −0.05, 0.00,  ±0.3 dB       top_2k_mer
   2/3 at 40, 35, 30, 25 and 20 dB C/N (model 39.07,   +0.01, −0.04 dB
   34.03, 29.19, 24.17, 19.15 dB)
   MER readout minus the reference model, 8K 64-QAM    −0.01, −0.01, 0.00,  ±0.3 dB       top_8k_mer
   2/3 guard 1/32 at 40, 35, 30, 25 and 20 dB C/N      0.00, −0.05 dB
   (model 39.11, 34.18, 29.14, 24.18, 19.20 dB)
   MER readout against the reference model, 2K         29.11 against        ±0.3 dB       top_2k_mer_16qam
   16-QAM 1/2 at 30 dB C/N                             29.11 dB
   MER readout against the reference model, 2K QPSK    24.16 against        ±0.3 dB       top_2k_mer_qpsk
   1/2 at 25 dB C/N                                    24.16 dB
   Relock after 34 symbols lost without a flush, 2K    Fade from 69.1,      Relock, no    top_2k_fade
   64-QAM 2/3 at 35 dB C/N (S1)                        lost at 72.0,        restart
                                                       locked at 127.1, no
                                                       restart, 220
                                                       correct, 3 flagged
   Equalizer MER, 2K 64-QAM 2/3, 0 dB echo at 461      60.5 dB (reference   45 dB         top_2k_64qam_echo
   samples                                             model 63.4 dB)
   Equalizer MER, 8K 64-QAM 2/3, 0 dB echo at 1843     61.5 dB (reference   45 dB         top_8k_64qam_echo
   samples                                             model 53.3 dB)
   MER readout against the monitor, same 8K case       56.89 against 57.00  ±0.3 dB       top_8k_64qam_echo
                                                       dB
   TPS frames in 2K read over APB against the frames   3 frames across      No wrong bit  top_2k_tps
   sent (the reference model decodes 5 frames of the   the boundary, 0
   same capture, none wrong)                           wrong bits
   Frame sync after a valid estimate, 2K               130.5 symbols        136 symbols   top_2k_tps
   Relock on an 8K guard 1/16 signal in auto mode      Lock lost at 18.9,   Relock from   top_2k_auto_mode
   after a 2K guard 1/4 one, no retune (symbols in 8K  flush into           CP_SEARCH
   periods from reset)                                 CP_SEARCH at 21.6,
                                                       one restart, lock
                                                       at 63.4, 63 new
                                                       packets, 4 flagged
                                                       at the change
   Retune under traffic from 2K QPSK 1/2 to 8K 16-QAM  Packet in flight     Lock from     top_2k_retune
   3/4 guard 1/8 (symbols in 8K periods from reset)    completed, flush     CP_SEARCH,
                                                       into CP_SEARCH at    24 packets
                                                       17.6, lock at 59.7,
                                                       no restart, 212 new
                                                       packets, none
                                                       flagged
   Per-carrier MER at 5 MHz, 25 dB C/N, ADC DC 40      Scattered 24.14,     0.3 dB comb,  top_5mhz_carrier_mer
   codes: scattered-pilot carriers against the         others 24.09 dB;     0.3 dB
   others, and carrier 1671 against its neighbours     23.45 against 24.14
   (S5)                                                dB
   Loss of signal for 100 symbols with timeouts of     Lock lost at 92.0,   Restart and   top_2k_signal_loss
   40 (64 for LOOP), 2K QPSK 1/2 at 20 dB C/N          one restart in the   relock
                                                       loss, signal back
                                                       at 189.1, lock at
                                                       259, 71 packets, 4
                                                       flagged
   TPS-driven acquisition, 2K 16-QAM 3/4 guard 1/8:    139.8 and 152.3      None (R13)    top_2k_tps_acq
   constellation and rate programmed from TPS, first   symbols after
   correct packet                                      reset
   Two Rayleigh paths at 0 and 250 samples, 100 Hz,    Lock at 70.0 held    Lock held     top_2k_rayleigh_100
   2K 16-QAM 1/2 at 30 dB C/N                          40 symbols, 138
                                                       packets, none
                                                       flagged
   Phase noise of 20 Hz linewidth, 2K 16-QAM 1/2 at    Lock held, 61        Reported      top_2k_phase_noise
   30 dB C/N                                           packets, none
                                                       flagged
   Two Rayleigh paths at 446 Hz, 1/(2·Ds·Ts), 2K       No lock in 150       Lock          top_2k_rayleigh_nyquist
   16-QAM 1/2 at 30 dB C/N (section 4.1)               symbols, 86          reported,
                                                       packets, 15          12 packets,
                                                       correct, 71 flagged  none wrong
   Window shift with paths at 40 and 501 samples (R1)  2016, unchanged      Unchanged     top_2k_r1
                                                       over 30 symbols
   Capture of kinds 0, 1 (twice) and 2 against the     Word for word        Equal         top_2k_capture
   boundary streams
   C/N at a post-Viterbi BER of 2·10^-4, 2K 64-QAM     17.20 against 17.20  0.3 dB        top_2k_sensitivity
   2/3 guard 1/4, block against the reference model    dB, −0.002 dB
   on the same capture (section 7.2)
   ==================================================  ===================  ============  =======================

The four MER readout rows were measured by ``make test`` with only those
tests named, after the reference model took the frequency interpolator of
the estimator datasheet, and not in the clean-clone run.

7.1 Acquisition and lock invariant
----------------------------------

The acquisition and tracking tests gave the figures below with the reset
registers (``LOCK_CFG.loop_wait`` 7), measured by ``make test
TESTS="top_2k_acq top_2k_drift top_8k_ppm"``. Times are in symbols of the
transmitted mode from the start of the run, where reset ends within 40 clock
cycles. The first lock is the first rise of ``o_lock``, and the residuals are
the largest that the lock invariant checker saw while ``o_lock`` was high. The
limit of the first correct packet is 140 symbols, and the residual thresholds
are 0.0125 spacings and 48.8 ppm at guard 1/4 and 0.0152 spacings and 59.2 ppm
at guard 1/32.

.. table:: Acquisition, lock and residuals

   ===================  =====  ==========  =======  ============  ==========  ============  =========
   Test                 Guard  Offset      ppm      First packet  First lock  Carrier       Sampling
   ===================  =====  ==========  =======  ============  ==========  ============  =========
   top_2k_acq_p84       1/4    +8.4        +50      49.3          63.0        0.000009      0.11 ppm
   top_2k_acq_p84_1_32  1/32   +8.4        −50      48.3          63.0        0.000021      0.35 ppm
   top_2k_acq_p05       1/4    +0.5        −50      48.6          59.3        0.000015      0.17 ppm
   top_2k_acq_m84       1/32   −8.4        −50      49.1          62.8        0.000009      0.41 ppm
   top_2k_acq_m84_1_4   1/4    −8.4        +50      48.1          61.8        0.000009      0.05 ppm
   top_2k_acq_p05_1_32  1/32   +0.5        +50      49.2          60.8        0.000015      0.41 ppm
   top_2k_acq_m75       1/32   −7.5        +50      48.8          62.6        0.000015      0.41 ppm
   top_2k_acq_m75_1_4   1/4    −7.5        −50      48.7          62.4        0.000015      0.17 ppm
   top_8k_ppm_p100      1/32   0           +100     None awaited  42.1        0.000183      0.51 ppm
   top_8k_ppm_m100      1/32   0           −100     None awaited  42.2        0.000275      0.47 ppm
   top_2k_drift         1/4    +0.1 ramp   0        None awaited  61.0        0.001681      0.06 ppm
   ===================  =====  ==========  =======  ============  ==========  ============  =========

The ppm column gives the testbench's sampling offset s, which is an ADC clock
s ppm slow. The 2K rows were measured with the extent hold of the tracking
datasheet (section 6.4), which delays the first window move and so the first
lock by about 14 symbols, and the 8K rows before it. Before the last change
of the integer search top_2k_acq_p05 delivered no packet, because every
integer search failed and restarted acquisition, and top_2k_acq_p84_1_32
gave its first packet at 65.5 symbols.
The reference receiver decoded the capture of every test above that passed
without a wrong packet (``check.py``). The top_2k_drift row was measured with the
ramp term of the carrier loop.

The checker runs in every top-level test. A sample of other tests gave the
results below (``make test`` with each name in ``TESTS``), with the largest
residuals while locked, the carrier residual in spacings. A test that never
locked leaves the invariant unexercised. Except for top_2k_lock_wait and
tb_lock_invariant, the runs of both tables used the earlier lock detector,
which cleared lock only after ``lock_count`` updates above its threshold,
and a limit of five periods. With that detector top_2k_lock_wait kept
``o_lock`` high 8.5 symbols after its carrier step and failed the invariant.
The two tests were run again with the present detector and the six periods
of the interface specification.

.. table:: Lock invariant in other top-level tests

   ===================  ==========  ============  ==========  =====================================
   Test                 First lock  Carrier       Sampling    Result
   ===================  ==========  ============  ==========  =====================================
   top_2k_qpsk          47.0        0.000031      0.06 ppm    Passes, also from a random start
   top_2k_qpsk_awgn     46.0        0.0018        3.70 ppm    Passes
   top_2k_qpsk_echo     46.1        0.000031      0.06 ppm    Passes
   top_2k_guard_1_32    47.1        0.000031      0.00 ppm    Passes
   top_2k_agc_step      47.0        0.00092       2.03 ppm    Passes
   top_2k_lock_wait     224.6       0.0400        0.06 ppm    Passes, o_lock falls 1.5 symbols
                                                              after the carrier step
   top_2k_hard_reset    47.0        0.000031      0.06 ppm    Passes
   top_2k_retune        47.0        0.000031      0.06 ppm    No violation. Fails on packets of the
                                                              new multiplex delivered in LOOP,
                                                              before the scoreboard moves to it
   top_2k_phase_noise   No lock     Not locked    Not locked  Fails, no lock within 150 symbols
   top_2k_rayleigh_100  70.0        0.0073        0.89 ppm    Passes
   ===================  ==========  ============  ==========  =====================================

Rayleigh paths and phase noise add no declared offset, so where they lock the
carrier loop's following of the channel's common phase counts as residual.

7.2 Sensitivity
---------------

``make test TESTS=top_2k_sensitivity`` gave the counts below (section 4.3),
on seed 1. Each point holds 290,304 information bits. The equalizer MER is
the block's at the equalizer boundary and the model's on the same symbols,
both weighted by \|H\|².

.. table:: Post-Viterbi bit errors at each point

   ==========  =========  ==============  ==============  ===========  ===========
   C/N (dB)    Symbols    Block errors    Model errors    Block MER    Model MER
   ==========  =========  ==============  ==============  ===========  ===========
   17.8        64–111     20              20              16.93 dB     16.93 dB
   17.4        120–167    20              20              16.52 dB     16.52 dB
   17.0        176–223    162             165             16.12 dB     16.12 dB
   16.6        232–279    169             161             15.72 dB     15.72 dB
   16.2        288–335    627             581             15.31 dB     15.31 dB
   ==========  =========  ==============  ==============  ===========  ===========

The block reaches 2·10^-4 at 17.196 dB and the model at 17.198 dB, so the
target is met with 0.002 dB between them. Error events come in bursts, so
the counts scatter (16.6 and 17.0 dB hold nearly the same count) and each
crossing is known to about 0.1 dB, while the block and the model, which
decode the same samples, differ by far less. With soft metrics taken before
the demapper's rounding and saturation the model crosses at 17.11 dB, which
puts the cost of the 5-bit format at about 0.09 dB. Both curves carry the
noise of the specified frequency interpolator. The model's earlier
least-squares fit on the strongest taps, run on a capture of the same test,
crosses at 16.85 dB, so a narrower interpolator for flat channels would gain about
0.3 dB of sensitivity.
