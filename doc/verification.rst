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
samples that the testbench writes, so both see the same seeds.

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

The same testbenches compile in Verilator, which measures line and branch
coverage.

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
   top_2k_qpsk, _awgn, _echo      2K QPSK 1/2 guard 1/4 at 8 MHz, noiseless, 10 dB AWGN and a static    Main path
                                  echo, random backpressure, soft metrics against the recursion
   top_2k_hard_reset,             Hard and soft reset in mid-traffic, an APB access and a stream        Resets
   top_2k_soft_reset              transfer in the first cycle after each, random start state
   top_2k_guard_*, top_8k_guard_* 2K and 8K at every guard, every packet correct and in order           Modes
   top_2k_16qam_*, top_2k_64qam_* 16-QAM and 64-QAM at rates 2/3 to 7/8, every packet correct           Modes
   top_2k_5mhz, _6mhz, _7mhz      5, 6 and 7 MHz channels, every packet correct                         Modes
   top_2k_agc_step                Received level step of 6 dB in mid-symbol while locked, both ways     Corner case
   top_2k_fifo_overflow           Sink stalls that overflow the packet FIFO, whole packets dropped      R6
                                  and counted, every delivered packet correct
   top_2k_reset_apb               An APB read or write in the first cycle after power-on reset, a       Registers
                                  hard reset and a soft reset
   top_random                     Mode, guard, constellation, rate and bandwidth drawn on fixed seeds   Modes
   =============================  ===================================================================  ===================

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
   APB access                   Read and write to every register, table access with 0 and 15   ``cg_apb_register`` (entry i is register i of
                                wait states, PSLVERR for each cause                             the map in offset order), ``cg_apb_table_waits``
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
   Per-carrier MER              Data, scattered-pilot and continual-pilot carriers (normalized  Not collected, the per-carrier MER is not
                                by each carrier's own data-cell count, not built yet)           built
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
add rows.

``make mutants`` builds each copy, runs its test and counts a kill only when
the test fails after the copy has built. A row whose waiver column names an
equivalence job (``eqy: dv/mutants/eqy/<id>.eqy``) is instead proved
equivalent to the product, and passes only if the proof does. At most two
rows may be waived with a written reason.

.. table:: Mutant results (make mutants)

   ==============================  ========
   Outcome                         Rows
   ==============================  ========
   Killed by a test                15
   Proved equivalent               14
   Waived with a reason            1
   Surviving                       0
   ==============================  ========
