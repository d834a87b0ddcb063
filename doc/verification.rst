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
decoder follows the sync rules of ``OUTER_CFG`` and ``OUTER_SYNC``, with the
reset values unless the capture's sidecar names others. Lock comes after
``sync_confirm`` sync bytes at one bit position. The kept phase then
flywheels through missed sync bytes with its packet counter and Forney
contents, and once the counter is confirmed only the byte that it expects
counts as a sync byte there. Sync is lost on the 4·``sync_hold``-th miss in
a row. The hunt runs on at every position, and ``sync_other`` confirmations
of another phase move sync to it without a loss. A confirmation is a sync
byte whose entry has a run of ``sync_confirm`` and a confirmed counter,
elsewhere or at the kept position with a count other than the kept one. A
move elsewhere starts a packet at its sync byte and discards the codeword
that the cut packet shortens, and a move at the kept position replaces only
the counter. The Forney contents, the fill and the output go on across a
move, and the descrambler runs on to the next group start of the new counter
(outer decoder datasheet, section 3). Output starts at the first group start
after the Forney fill once the packet counter is confirmed. The model leaves
out the doubt flags of that datasheet, section 3.6, so it flags a codeword
only when RS finds it uncorrectable. Its channel estimate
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

``make test-all`` runs every unit test, a folder under ``dv/unit`` that holds a
``test.f`` and is built on its own, and every top-level test, a folder under
``dv/top`` that holds a ``test.svh``. ``make test``, which CI runs, leaves out
the long tier of section 2.1. The top-level tests share one build of
the top-level testbench and are chosen at run time by ``+test=<name>``
(``doc/testbench.rst``, section 6). Independent runs go side by side, ``JOBS``
at a time. A test passes when its optional ``gen.py`` exits with 0, the
simulation exits with 0 and prints ``TEST PASSED``, and its optional
``check.py`` exits with 0. Each testbench has a cycle watchdog, and each step
is also stopped after ``TEST_TIMEOUT`` seconds of wall time (3600 by
default). A test that can't run, crashes or times out has failed. Tests listed in
``dv/known_failures.txt`` still run, and their failures are reported as known
(see the known issues), except a time-out, which fails a listed test too. The run ends with the line ``N passed, N failed``.
The tests start longest first, by the wall times of ``dv/test_times.txt``,
which ``make test RECORD_TIMES=1`` rewrites from the run logs.

The same testbenches compile in Verilator, which measures line and branch
coverage in ``make coverage``, the last step of ``make ci``. The tests of
``dv/coverage_tests.txt`` must pass there as in the simulator, so a count
that differs between the two is found in CI. ``make coverage
COVERAGE_LIST=<file>`` with a list of one line, such as
``top/top_2k_stats: reason``, runs one test in Verilator.

2.1 Test Tiers
--------------

CI must finish within 30 minutes on eight cores and 100 minutes on two, so
the top-level tests are split into two tiers. ``make test`` runs the CI tier,
which is the reference-model self-check, every unit test and the top-level
tests that ``dv/long_tests.txt`` does not list. ``make test-long`` runs the
listed tests alone, and ``make test-all`` runs both tiers. With ``TESTS``,
``make test`` runs the matching tests of both tiers. ``dv/long_tests.txt``
holds one line per test, ``name: reason``, where the name is a test folder
(every run of it) or one run such as ``top_2k_qpsk@random``, and the reason
names the CI tests that run the same units. A name that matches no test
fails the run, so that a test can't drop out of both tiers.

Every top-level test runs the whole block, so the long tier covers every
unit. A change to any file under ``rtl/``, or to the testbench and model
that the top-level tests use (``dv/tb``, ``dv/top`` and ``dv/model``), must
pass ``make test-long`` on the tree that lands, in addition to CI, before it
lands. A change elsewhere needs CI alone. A new top-level test joins the CI
tier only where CI keeps its margin on eight and on two cores (sections 2.2
and 2.3), and it is
otherwise listed in ``dv/long_tests.txt``.

The CI tier holds the top-level tests below. Each feature of the block has
at least one of them, except those named in the last row, whose tests take
too long for CI.

.. table:: Top-level tests of make test (CI tier)

   =====================  ===================================================================
   Test                   Features it runs
   =====================  ===================================================================
   tb_bad_tables,         Testbench self-checks: table checks, checkers against planted
   tb_channel,            faults, channel models against their statistics, transmitter
   tb_checkers,           captures decoded by the reference model
   tx_model_loopback
   top_2k_qpsk_echo       Main path through a static echo, extent-following interpolator,
                          random sink backpressure (also the top-level test of
                          ``make coverage``)
   top_2k_reset_apb       Hard and soft reset, APB access in the first cycle after each
   top_2k_acq_m84         Integer offset search at −8.4 spacings, −50 ppm, guard 1/32
                          detected, first correct packet within 140 symbols
   top_2k_acq_echo_460    Acquisition through a 0 dB echo at 460 samples, 64-QAM 2/3
   top_2k_guard_1_16      Guard 1/16
   top_8k_guard_1_32      8K FFT, 8K pilot lists and deinterleavers
   top_2k_7mhz            Resampler at 7 MHz
   top_2k_16qam_2_3       16-QAM, rate 2/3
   top_2k_64qam_7_8       64-QAM, rate 7/8
   top_2k_tps_acq         TPS frame sync, constellation and rate taken from TPS, 16-QAM 3/4
                          at guard 1/8
   top_2k_mer_qpsk,       MER readout against the reference model, QPSK at 25 dB and 64-QAM
   top_2k_mer             at five C/N steps from 40 to 20 dB
   top_2k_true_mer,       MER readout and noise variance against the true MER of the
   top_2k_true_mer_qpsk,  received signal, 64-QAM, 16-QAM and QPSK on a flat channel
   top_2k_true_mer_16qam
   top_2k_capture         Capture buffer, every kind
   top_2k_fifo_overflow   Packet FIFO overflow, whole packets dropped and counted, fifo_drop
                          interrupt, rate 7/8
   top_2k_stats           Statistics windows, channel bit errors of the re-encoder, RS counts
                          (also in ``make coverage``, so in Verilator as well)
   top_2k_cover_carrier   Relock from LOOP without a flush
   Long tier only         Retune and auto mode, lock held through Rayleigh fading, phase
                          noise, drift, switched SFN paths and tuner offsets, TPS frames read
                          by firmware, per-carrier MER, MER against the true MER, budget
                          lines, sensitivity, implementation MER, true MER through an echo
   =====================  ===================================================================

The long tier holds every other top-level test, ``tb_lock_invariant``
included. ``dv/long_tests.txt`` gives the reason for each.

2.2 CI Run Time
---------------

CI must pass within 30 minutes on eight cores and 100 minutes on two. On
eight cores the limit is the tighter one, because the longest top-level
test of ``make test`` and the longest test of ``make coverage`` each run on
one core while the others finish early. ``JOBS`` defaults
to ``nproc``, which counts only the cores that the run may use, so a CI run
on two cores runs two jobs. ``.ci/run`` runs the steps of ``make ci`` one at
a time and prints the wall and CPU time of each.

The steps were timed in a clean clone with an empty ``HOME``, held to two
free cores by ``taskset``, on the merged tree. The run of ``bash .ci/run``
stopped in ``make mutants`` on row 41, whose equivalence job did not yet read
the decision bias lookup. After that fix the row was proved on its own, and
``make formal`` and ``make coverage`` were run in the same clone on the same
two cores. In that coverage run four tests failed on a bias-bin assertion
of the equalizer that had no result qualifier and tripped in two-state
simulation, which has since been fixed. The steps are therefore timed one by
one, not as one passing run.

.. table:: Steps of make ci on two free cores

   ================  ==========  ==========  ====================================================
   Step              Wall (s)    CPU (s)     Result
   ================  ==========  ==========  ====================================================
   Python packages   about 40                Installed into ``build/venv``
   make lint         6           6           Clean
   make test         1206        2286        Model self-check 28 passed, then 76 passed and 2
                                             known failures
   make elab         0           0           Clean
   make mutants      about 460               Every row but 41 as in the table, row 41 proved
                                             alone after the fix
   make formal       65                      Every proof passes
   make coverage     867         1728        Failed: eqm_arith, eqm_mer, reset_unknown and
                                             top_2k_qpsk_echo stopped on the bias check
   ================  ==========  ==========  ====================================================

The steps add up to about 45 minutes on two cores. A later run of
``bash .ci/run`` on the final tree, in a clean clone with an empty ``HOME``
on eight idle cores, passed in 1,397 s (23.3 minutes): make lint 3 s, make
test 420 s (76 passed, 2 known failures), make elab 0 s, make mutants 205 s,
make formal 65 s and make coverage 686 s, with 6,194 s of CPU in all. On an
earlier tree, whose long tier held 75 runs, ``make test-long`` took 46
minutes with six jobs on six cores shared with other work (67 passed and 8
known failures).

2.3 Run Time with the Hold after Lock
-------------------------------------

The hold after lock (testbench datasheet, section 4.8) lengthens every test
that ended within N + 4 symbols of a rise of ``o_lock``, and
``make coverage`` now runs top_2k_stats in Verilator beside
top_2k_qpsk_echo. The whole CI was not run again. The CI top-level tests
were run one at a time in each of two processes (``make test TESTS=...
JOBS=1``) on eight cores shared with other work, and the new run time was
estimated from them as follows.

* The length of each test in symbols before and after the change is read
  from its log. The hold prints the symbol at which ``env.finish()`` was
  called and the symbol to which it held, and the run ends at the latter.
  The ratio of the two lengths scales the test's time in
  ``dv/test_times.txt`` as it stood before the change, and tests with no
  new run keep their time. The file now holds the times of the loaded runs,
  which only set the order of the tests.
* Times in that file are about 1.46 times those of the clean run on eight
  cores, because its longest CI test, top_8k_64qam_echo at 615 s, set the
  420 s of ``make test`` there. On eight cores ``make test`` takes the
  longer of its longest test and an eighth of its CPU time (2,286 s in the
  two-core run, scaled with the sum of the test times), and on two cores it
  scales with the sum of the test times.
* In ``make coverage`` on eight cores the top-level build and the longest
  top-level test run one after the other. top_2k_stats took 5.1 times as
  long in Verilator as in the simulator in runs on the same loaded machine,
  and top_2k_qpsk_echo is taken to scale the same way, which leaves about
  146 s of the 686 s of the clean run for the build and the merge.

The figures are listed below. The other steps keep their times of
section 2.2.

.. table:: Estimated CI time with the hold after lock

   ================  ================  ================  ================  ================
   Step              Eight cores, was  Eight cores, now  Two cores, was    Two cores, now
   ================  ================  ================  ================  ================
   make test         420 s             about 285 s       1206 s            about 1200 s
   make coverage     686 s             about 1230 s      867 s             about 1500 s
   Whole CI          1397 s            about 1800 s      about 45 min      about 55 min
   ================  ================  ================  ================  ================

The figures for ``make test`` are those with top_8k_64qam_echo and
top_2k_true_mer_echo moved to the long tier. Without the move its longest
test would still set 420 s. On eight cores the estimate is 30 minutes, at
the limit and not under it. Its largest new term is top_2k_stats in
Verilator, about 1,080 s after the top-level build. Moving further tests out
of ``make test`` gains little, because that step is then bound by
top_8k_guard_1_32 and by its CPU time. The loaded run of top_2k_stats in Verilator used 1,200 s of CPU,
so on an idle machine it should take between about 750 and 1,200 s, and the
whole CI between about 25 and 32 minutes. A timed run of ``bash .ci/run``
on eight idle cores must confirm the limit before the change lands. On two
cores the coverage step takes the CPU time of top_2k_stats on one of its two
workers, and CI stays far inside 100 minutes. The long tier is estimated in
section 2.4.

2.4 Long Tier on the Merged Tree
--------------------------------

``make test-long`` has not been run whole on the merged tree. Its tests were
run there in parts with ``make -o test-model test-long TESTS=<name>``, two
simulations at a time on eight cores shared with other work at a load
average of up to 27. The runs below came after those of known issues,
section 1.4. Their wall times are 0.6 to 2.2 times their CPU times, as the
load changed, and ``dv/run_tests.py --no-run --record-times`` wrote them
into ``dv/test_times.txt``, where they set only the order of later runs.

The runs, their results and their times are listed below. The CPU time is
that of the run's simulator and Python processes for the first seven runs,
that of the simulator alone for the last eight, and it was not sampled for
two runs.

.. table:: Long-tier runs on the merged tree, loaded machine

   =========================  ========  ========  ========
   Test                       Result    Wall (s)  CPU (s)
   =========================  ========  ========  ========
   tb_lock_invariant_det      Passed    624       371
   top_2k_relock_timeout      Passed    504       326
   top_2k_lorentz_2hz         Passed    846       493
   top_2k_true_carrier_mer    Passed    1676      888
   top_2k_sensitivity         Passed    1314      596
   top_2k_chest_noise         Passed    337       202
   top_2k_flush_status        Passed    559       284
   top_2k_need_frame          Passed    665       not taken
   top_2k_window_lower        Passed    329       not taken
   top_2k_carrier_length      Passed    255       141
   top_2k_guard_1_32          Passed    256       142
   top_2k_qpsk_awgn           Passed    253       179
   top_2k_acq_p84_1_32        Passed    241       172
   top_2k_acq_m75_1_4         Passed    174       185
   top_2k_guard_1_8           Passed    157       168
   top_2k_acq_p05_1_32        Passed    77        126
   top_2k_echo_guard          Passed    85        145
   =========================  ========  ========  ========

The whole long tier of 110 runs is estimated at about 64 minutes on eight
idle cores. Each run is given its CPU time where the table has one, because
eight runs on eight cores get about one core each. The simulator can use
more than one thread, so a run on a lightly loaded machine can end sooner
(top_2k_acq_p05_1_32 took 77 s of wall for 126 s of CPU). A run timed only in
``dv/test_times.txt`` before these runs is given that time divided by 1.46
(section 2.3), and a run timed on the merged tree without its CPU time is
given its wall time divided by 1.67, the ratio of the runs above. The 33
runs with no time at all are given the mean of the timed runs of their mode
(247 s in 2K, 345 s in 8K). The runs are then placed longest first on eight
jobs, as ``dv/run_tests.py`` starts them, and the busiest job sets the
figure. The untimed runs include the longest lock holds and most 8K tests,
and older times in ``dv/test_times.txt`` do not all include the hold after
lock (top_2k_guard_1_32 took 142 s of CPU against 109 s from its older
time), so the figure is more likely low than high. A run of
``make test-long`` on eight idle cores must confirm it.

2.5 Two-Core Run Time with Shared Builds
----------------------------------------

CI is to take 80 minutes or less on two cores, well inside the 100 minutes
of section 2.1, so that the tests and mutant rows still to land fit. On the tree
before the changes below, a clean-clone ``bash .ci/run`` with an empty
``HOME`` held to two cores passed in 96.0 minutes: make test 32.6, make
mutants 20.0, make formal 2.2 and make coverage 40.6 minutes. Four parts of
that time bought no check:

* ``make mutants`` ran the simulation of a killed row to its end after the
  first error had already failed the test. Row 4 ran 10 s in the simulator,
  and it now ends at its first error after 0.3 s.
* ``make mutants`` ran a test's ``gen.py`` again for every row of the test.
  It takes 16 s for ``fe_chain`` and 14 s for ``outer_stream``, which 11
  simulated rows run.
* ``make mutants`` ran the partitions of each proof one at a time, so the
  proof of row 5, whose partitions took up to 8 minutes each, held one core
  while the other ran out of rows.
* ``make coverage`` made the two precompiled headers of every unit model,
  13.6 s of the 25.6 s of CPU that the ``fe_chain`` model took to compile.

The changes are given in section 6 and in the coverage datasheet, section 1.
Every test, check, coverage figure and mutant row stays as it was.

The steps were timed after the changes in clean clones of the tree with an
empty ``HOME``, each held to two cores by ``taskset``. ``bash .ci/run`` ran
make lint to make formal on one pair of cores. Its make coverage had not
ended when the time for the measurement ran out, so make coverage was timed
alone in two further clones on another pair of cores. The table gives the
second of these runs, at a load average of 12 to 22. The first, at a load
average of 45 to 64, took 2828 s of wall time and 4798 s of CPU with the
same results. On the tree of the measurement every top-level test stopped, because the
firmware model's write of ``CHEST_CFG`` left the new ``phase_run`` field at
0 and was answered with PSLVERR (since fixed in the firmware model), so the
clones carried the register change reverted and nothing else. The
machine was shared with other test runs at a load average of 45 to 64 on
eight cores during make test and of 6 to 22 during make mutants and make
formal, so the wall times are upper bounds. Each step keeps both workers busy until its last
test, so half its CPU time is a closer estimate of the run on two free
cores. The results are listed below.

.. table:: Steps of make ci on two cores before and after the changes

   ================  ============  ==========  ==========  ==========  ==============================================
   Step              Before (min)  After,      After,      Half the    Result after
                                   wall (s)    CPU (s)     CPU (min)
   ================  ============  ==========  ==========  ==========  ==============================================
   make lint         not given     16          9           0.1         Clean
   make test         32.6          4295        3890        32.4        Model self-check 28 passed, then 84 passed
   make elab         not given     0           0           0.0         Clean
   make mutants      20.0          1272        2456        20.5        68 killed, 17 proved equivalent, 2 waived
   make formal       2.2           95          161         1.3         Every proof passes
   make coverage     40.6          2334        4616        38.5        49 passed, lines 8479 / 8588 (98.7 %),
                                                                       branches 3960 / 4083 (97.0 %)
   Sum of the steps  96.0          8012        11132       92.8
   ================  ============  ==========  ==========  ==========  ==============================================

The 80 minutes are therefore not shown. By CPU time the run needs about 93
minutes of two cores, against 96.0 minutes of wall time before, and CPU time
taken on a loaded machine can be higher than on a free one. No CPU time of
the run before the changes was recorded. The parts below were measured one
by one.

* Row 4 of ``fe_chain`` took 16.4 s of CPU alone before the change. After
  it, eleven rows of ``fe_chain`` and ``outer_stream`` took 75.5 s together,
  about 7 s each. 70 of the 87 rows are simulated, so the saving is at most
  about 650 s. The equivalence proofs took 2,089 s of the 2,456 s of make
  mutants, and row 73 alone 362 s, so the proofs now set that step.
* The shared headers save about 13 s of CPU in each of the 25 unit builds
  that use them, about 325 s. Three unit builds and the top-level build
  keep their own precompiled header, and twelve small unit builds make
  none. In the first make coverage the unit builds took 1,608 s of CPU in
  all, and the runs 3,070 s, of which top_2k_stats took 1,215 s,
  top_2k_qpsk_echo 723 s and inner_ppm 501 s in Verilator. Compiling the
  models at ``-O2`` in place of ``-Os`` did not shorten the run of
  ``trk_timing`` (83.8 s of CPU with either).
* make test took 3,890 s of CPU for its 84 runs. It is unchanged and is now
  the largest step.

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
                                  outputs and every register known through acquisition on a 2K OFDM
                                  signal at the AGC target, and LOCK_STATE past AGC at the end. The
                                  same bench runs on the synthesized netlist (make netlist-reset)
   reset_unknown_tuner            The same with the signal 6 dB below the AGC target, so that the      Reset
                                  tuner word moves: at least one tuner update, and the final word
                                  within the lock band of the word that brings the signal onto the
                                  target
   fe_*                           Stage noise and images against the numeric budget at every           R7, S5
                                  bandwidth and ±100 ppm, DC offset at 5 MHz, AGC step, NCO SFDR
   acq_*                          Coarse timing within ±Nu/24, echo at the guard length, plateau        R3, R10, S2
                                  across the period boundary, half-spacing offset, integer search
   fft_*                          SQNR against a floating-point FFT, back-to-back symbols,              R11
                                  pre-pass length, overrun
   trk_*                          Window placement, single-symbol phase step, window ramp               R5, S4
   trk_status                     The whole tracking unit with idle inputs: every field of its status   Status
                                  table at 0 after reset, 2K and 8K timing reports, an integer word,
                                  a flush and a second reset, with no window, carrier or word sent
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
   make test-model                Table checks, transmitter to receiver loopback in the model, move     R4
                                  of outer sync after slips of 600 bits and of 3 and 5 packets
   tx_model_loopback              The testbench transmitter's captures decoded by the reference model   Testbench
   tb_checkers                    The testbench checkers against hand-worked cases and planted faults   Testbench
   tb_bad_tables                  The testbench's table checks pass the team's sets and reject          R4
                                  bad_cp_2k.hex
   tb_lock_invariant,             The lock invariant checker on a locked DUT, handed wrong offsets,     Testbench
   tb_lock_invariant_det          an uncovered loop, a raised threshold, changed detector settings
                                  and no offset at all
   tb_channel                     Rayleigh autocorrelation against J0, Wiener phase against its         Testbench
                                  linewidth, switched paths, tuner offset against the IF rotation
   top_2k_qpsk, _awgn, _echo      2K QPSK 1/2 guard 1/4 at 8 MHz, noiseless, 10 dB AWGN and a static    Main path
                                  echo, random backpressure, soft metrics against the recursion
   top_2k_hard_reset,             Hard and soft reset in mid-traffic, an APB access and a stream        Resets
   top_2k_soft_reset              transfer in the first cycle after each, random start state
   top_2k_guard_*,                2K and 8K at every guard, every packet correct and in order           Modes
   top_8k_guard_*
   top_2k_16qam_*,                16-QAM and 64-QAM at rates 2/3 to 7/8, every packet correct           Modes
   top_2k_64qam_*
   top_2k_5mhz, _6mhz, _7mhz      5, 6 and 7 MHz channels, every packet correct                         Modes
   top_2k_agc_step                Received level step of 6 dB in mid-symbol while locked, both ways,   Corner case
                                  packets correct or flagged, MER back within 1 dB in 8 symbols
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
   top_2k_true_mer,               MER_AVERAGE and NOISE_VAR against the true MER and noise of the       MER readout
   top_8k_true_mer,               received signal at five C/N steps from 40 to 20 dB, 64-QAM flat and
   top_2k_true_mer_echo,          through a 0 dB echo at 0.9 Ng, 16-QAM at 30 dB, QPSK at 25 dB
   top_8k_true_mer_echo,
   top_2k_true_mer_16qam,
   top_2k_true_mer_qpsk
   top_2k_true_carrier_mer        Per-carrier MER over 256 symbols against the true per-carrier MER     MER readout
                                  at 35 and 20 dB C/N, not-measured flags, no scattered-pilot comb
   top_8k_ir_drops                IR_DROPS stays 0 with requests at the tightest window rate, through   Impulse-response
                                  lock, a soft reset and relock                                         path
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
   top_2k_acq_echo_*,             First correct packet within 140 symbols and lock held through a 0     R12, R3
   top_8k_acq_echo_*              dB static echo at 0.5 to 0.95 Ng and at 460 samples, 30 dB C/N
   top_2k_image_lock_mer,         Two starts that acquisition reads on the Nu/3 image of a noiseless   R3, X1
   top_2k_image_lock_mer_b,       0 dB echo at 460.8 samples and one that it reads right, 2K 64-QAM
   top_2k_lock_mer_start_246      2/3: every equalized symbol from the rise of o_lock at least 45 dB
                                  against the transmitted cells, each carrier weighted by the
                                  squared magnitude of the channel, lock held 30 symbols, no packet
                                  missing or flagged, no decoded bit wrong
   top_8k_image_lock_mer          The same in 8K through a 0 dB echo at 1843.2 samples (0.9 Ng) from   R3, X1
                                  a start that acquisition reads on the image (EXTENT.span 889)
   top_2k_gain_static,            No gain change after FILL on a static channel, counted at            Numeric budget
   top_8k_gain_static_echo        o_agc_gain and against GAIN_CHANGES
   top_2k_64qam_echo_floor,       Implementation MER and the 8K channel-estimate line at their         Numeric budget
   top_8k_64qam_echo_floor,       figures before the tuner word was confined to the guard
   top_8k_budget_held_floor
   top_2k_true_mer_echo6          MER_AVERAGE and NOISE_VAR against the true MER through a 6 dB echo   MER readout
                                  at 0.3 Ng, 30 to 20 dB C/N
   top_2k_drift, top_8k_ppm_*     Tuner drift, 8K guard 1/32 at ±100 ppm, lock held                    Tracking
   Every top-level test           The lock invariant of the interface specification, section 8.6,      Lock invariant
                                  against the channel's true offsets
   top_2k_echo_guard, top_2k_r1   0 dB echo at the guard length, paths at 40 and 501 samples            Corner cases, R1
   top_2k_rayleigh_*,             Rayleigh paths at 100 Hz and at 1/(2·Ds·Ts), phase noise of 20 Hz     Doppler, phase
   top_2k_phase_noise             linewidth                                                             noise
   top_2k_rayleigh_100,           Lock held for 300 symbols (150 in 8K) through two Rayleigh paths at   Doppler
   top_2k_doppler_180,            100 Hz and at 0.4 of the Doppler bound, packets and bit errors as
   top_8k_doppler_45              in section 4.6, class chosen by firmware from DOPPLER
   top_2k_rayleigh_30_hold,       Lock held for 300 symbols at 30 Hz in 2K and 150 at 10 Hz in 8K at    Doppler
   top_8k_rayleigh_10_hold        the reset settings, packets and bit errors as in section 4.6
   top_2k_rayleigh_28_fixed       Two Rayleigh paths 250 samples apart at 28 Hz, 30 dB C/N, 16-QAM     Doppler, X1
                                  2/3, fixed class, from symbol 122, fading draws 1 and 7 (the second
                                  read on the image at acquisition): lock held 300 symbols, every FFT
                                  window of a locked period holds both paths inside its guard span,
                                  packets and bit errors as in section 4.6
   top_2k_doppler_readout_*,      DOPPLER within the limit of a reading (section 4.7) at 0 to 180      Doppler, W3
   top_8k_doppler_readout,        Hz, and below the moderate class on a static channel at 15 dB
   top_2k_doppler_static          C/N, four readings over two averages of the sums, no fall of
                                  o_lock inside a hold after lock, packets and bit errors as in
                                  section 4.6
   top_2k_detector_moderate,      A carrier step of twice the invariant threshold drops o_lock within   Lock invariant
   top_2k_detector_fast           N periods under the moderate and high classes
   top_2k_lorentz_2hz,            Tuner phase noise of 2 Hz Lorentzian linewidth: first packet within   Phase noise
   top_8k_lorentz_2hz             140 symbols in 2K, lock held, every packet correct
   top_2k_sfn_on, top_8k_sfn_on,  A 0 dB static path at 0.9 Ng switched on or off while locked,         SFN echoes
   top_2k_sfn_off                 o_lock low only while a path lies outside the window's guard span
                                  and for at most 8 symbols, no packet missing, flagged packets only
                                  within 12 symbols, pilot phase never lost
   top_2k_sfn_first_fade          Two Rayleigh paths 0.8·Ng apart at 20 Hz, lock held 300 symbols,      W4
                                  packets and bit errors as in section 4.6
   top_2k_echo_ng_on,             A 0 dB path at exactly Ng switched on while locked, 2K and 8K, the    W5
   top_8k_echo_ng_on              path switch checks above
   top_2k_pre_echo_on             A path 6 dB weaker switched on 0.4·(P − Ng)/2 before the main path,   SFN echoes
                                  the path switch checks above
   top_2k_weak_echo_on            A path 20 dB down at 0.1·Ng switched on while locked, the path        SFN echoes
                                  switch checks above on a change that needs no window move
   top_2k_symbol_removed,         One whole symbol removed from the ADC stream while locked, 2K QPSK    Outer sync
   top_8k_symbol_removed          1/2 and 8K 64-QAM 7/8: packets in order and none repeated, only
                                  codewords of the removed symbol missing and no more than the outer
                                  decoder datasheet allows, the new byte phase within its bound
                                  counted from the first packet decoded without error (section 3.4),
                                  the time to that packet printed
   top_2k_flat_fade               A 20 dB flat fade of 10 symbols at 30 dB C/N while locked, no         Outer sync
                                  packet missing, no restart
   top_2k_reading_*               A first path at −6, 0 and +6 dB switched on after lock 250, 461      X1
                                  and 512 samples ahead of another, and the first of three equal
                                  paths at 0, 250 and 500: the anchor move within the wait that the
                                  datasheets allow, then EXTENT spans the true spread, every window
                                  fits, packets correct
   top_8k_tuner_p100,             8K guard 1/32 at ±100 ppm with the tuner on its own oscillator, so    Tracking
   top_8k_tuner_m100              the clock error also offsets the carrier by ±0.82 spacings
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
   top_2k_relock_timeout          Relock from SYNC into LOOP with the SYNC count above TO_LOOP, LOOP   Lock states
                                  left for FILL within TO_LOOP windows without a restart, then lock
   =============================  ===================================================================  ===================

4.1 Doppler at the grid bound
-----------------------------

At 1/(2·Ds·Ts) the pilot history samples each carrier exactly at the Nyquist
rate of its fastest Doppler component, so the channel estimate cannot follow
the channel and the specification sets no lock, packet or BER figure there.
Lock must hold only at 0.4 of the bound and below (section 4.4).
``top_2k_rayleigh_nyquist`` therefore reports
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
receiver and counts its errors on the same symbols.
The reference receiver estimates the channel by linear time interpolation
of the pilots over Ds = 4 and frequency interpolation with the set of the
loaded coefficient table that the reset thresholds choose for its measured
extent, equalizes each cell with one tap, weights the soft metrics of the
architecture description (section 4.3) by the CSI (\|H\| over its mean) and
decodes the whole capture with a Viterbi decoder that traces back once from
its best final state, with no limit of depth. For each curve,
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

4.4 Lock through fading channels
--------------------------------

The lock-hold tests measure how long lock lasts, not only whether it comes.
Each counts the hold from the first rise of ``o_lock`` and stops at the
first fall, and the lock invariant checker runs throughout. Rayleigh paths
and phase noise declare no carrier offset, so the carrier loop's following
of the channel's common phase counts against the invariant, as at the
Doppler bound. The Doppler figures are fractions of the bound 1/(2·Ds·Ts) of
the slanted pilot grid (Ds = 4), 446 Hz in 2K and 112 Hz in 8K at guard 1/4
and 8 MHz, so that 180 Hz and 45 Hz stress both modes equally. The phase
noise of 2 Hz linewidth stands for a tuner, about −85 dBc/Hz at 10 kHz. The
20 Hz case and the bound stay reported only.

The single-frequency-network tests switch a second 0 dB path at 0.9·Ng on
or off at a symbol boundary while the block is locked. The channel extent
then jumps, and the estimator's interpolator and the timing loop must follow
within 16 symbols. A fall of ``o_lock`` and the relock are allowed, and so
are flagged packets and the gaps that ``cdm_lock_periods`` allows, as in
section 4.1.

The tuner tests give the ADC clock an error of ±100 ppm while the tuner's
own oscillator keeps the IF fixed, so the clock error also moves the
carrier by ±0.82 spacings in 8K. The existing top_8k_ppm tests keep the IF
locked to the ADC clock and so have no carrier offset.

4.5 MER against the received signal
-----------------------------------

The reference model gives two MER figures for every run. Its readout is the
MER of its own equalized cells against the transmitted cells, through the
channel estimator of the estimator datasheet, and it is what the
readout-against-model tests (section 4.2) compare with. The model adds to it
the estimate noise correction C_s of the equalizer datasheet (section 6.8),
which it computes from the coefficients of the set its extent selects by the
rule of that section. The true MER measures the model's received cells Y
against H·X, where X is the transmitted cell and H the channel of the
capture's echoes with one gain and one delay fitted to each symbol, so no
estimate enters it. Both are given per carrier too (testbench description,
section 4.5).

``make test-model`` checks the true MER in two cases. Cells through a known
echo, gain and delay with noise of known power give the true MER of that
noise within 0.02 dB, the noise per cell within 0.05 dB, and the per-carrier
MER within 0.01 dB on average and 0.05 dB rms over 48 symbols. A loopback
through an echo at 25 dB C/N gives the MER that the noise level and the echo
predict within 0.15 dB. A third case runs the model's estimator on noise
alone and finds the noise gain of every set in both modes within 3 % of the
closed form (1.6 % at most was measured).

The true-MER tests take every limit as 0.3 dB against the true figure.
Single per-carrier values are not held to it. Over 256 symbols the product
of the cell noise and the estimate noise spreads one carrier by about 0.15
dB rms, and the band-edge carriers keep the offset of the equalizer
datasheet (section 6.8), so the model's own corrected readout misses 0.3 dB
on about 5 % of the carriers. The limit applies to the mean over all
measured carriers and over the scattered-pilot and other carriers
separately, and the spread of single carriers is reported beside the
model's. A limit on single carriers needs the longest window of 1024
symbols, which halves the spread.

4.6 Packets and bit errors through fading
-----------------------------------------

At 30 dB C/N the Rayleigh channels of the Doppler tests lie far above what
their modes need in Rayleigh fading, so a receiver that works delivers them
with almost no flagged packet. The loss of the block is judged against the
floating-point model decoding the same ADC capture with its own estimator
(time, then frequency interpolation) at the block's window positions
(testbench description, section 4.9). The model's flagged packets and bit
errors are each test's baseline, and the test prints them.

Every period of ``o_lock`` high of a Rayleigh or Doppler test must meet the
limits below. Decoded bits are the information bits that the decoded-bit
checker compares at the Viterbi output. The block's wrong bits are counted
over every bit that the checker compared in the period, including the few
that lie past the end of the model's decode. No packet may be lost while
``o_lock`` stays high, and packets lost while it is low are printed.

.. table:: Limits in each lock period through Rayleigh fading

   ===========================================  ==============================================
   Figure                                       Limit
   ===========================================  ==============================================
   Flagged packets, QPSK and 16-QAM             1 % of the packets delivered
   Flagged packets, 64-QAM or 180 Hz Doppler    2 % of the packets delivered
   Wrong decoded bits                           2 × the model's on the same bits, plus 10^-5
                                                of the bits checked
   ===========================================  ==============================================

The limits apply to top_2k_rayleigh_30_hold, top_8k_rayleigh_10_hold,
top_2k_rayleigh_100, top_2k_doppler_180, top_8k_doppler_45, every
top_*_doppler_readout_* test, top_2k_doppler_static, top_2k_sfn_first_fade,
top_2k_rayleigh_99_moderate and top_2k_rayleigh_28_fixed. The static test
has no Rayleigh path and is held to the same limits on its own capture.
top_2k_rayleigh_nyquist stays reported only for lock (section 4.1) and
prints the same figures without the packet and bit-error limits, while its
packets must still be correct or flagged and none may be lost while it is
locked. top_2k_rayleigh_100, top_2k_doppler_180 and
top_2k_rayleigh_99_moderate also keep their limit on the packets flagged over
the whole run.

4.7 Doppler readout against the model
-------------------------------------

``dv/model/doppler_readout.py`` is a floating-point reference of the readout
of the tracking unit datasheet (section 6.5). It sums the lag-1 and lag-2
products of the rotated continual pilots over every pass that adds, forms
q = 1 − \|C2\|²/\|C1\|² over each block of 2^n passes, and finds the spread
whose classical spectrum gives the same q by bisection over the first lobe
of J0(4π·f_D·Ts). It uses neither the tables nor the floors of the block.

``make test-model`` checks the reference in two cases. The first inverts q
over 0 to 12,400 LSB, checks the first-order law q = 3/2·(2π·f_D·Ts)² and
the end of the range, and reproduces the 5 % and 95 % points of the readout
table of the tracking unit datasheet on the loop model's channels. It
allows 2 LSB and finds them exactly. The second sums 32 draws of 258 symbols
of two equal paths at 0 and 250 samples, drawn with the testbench's sum of
sinusoids, into one reading, so that the scatter of a single fade pattern
stays far inside the limit of a reading (20 % or 10 Hz of the path Doppler,
and below 576 on a static channel). Its results are listed below.

.. table:: Pooled readings of test_doppler_readout_jakes

   ======  ========  ======  =========  ==========
   Mode    Doppler   C/N     Reading    In Hz
   ======  ========  ======  =========  ==========
   2K      0 Hz      15 dB   8          0.4
   2K      45 Hz     30 dB   851        46.4
   2K      100 Hz    30 dB   1,836      100.0
   2K      180 Hz    30 dB   3,313      180.5
   8K      0 Hz      30 dB   18         0.2
   8K      45 Hz     30 dB   3,313      45.1
   ======  ========  ======  =========  ==========

Given the output folder of a readout test, the script feeds the reference
the pilots of every carrier pass of the capture from four sources:

* the true channel, from path gains regenerated from the Rayleigh stage's
  seed with the testbench's own generator and averaged over each FFT window,
* the model's pilots at the block's windows with the tuner's steps undone,
  as the fading check decodes them (testbench description, section 4.9),
* the block's carrier-pass bins at the continual pilots, turned by the
  window ramp that the rotated cells show, which are the pilots that the
  readout takes,
* the block's channel estimates at the continual pilots.

The block's pilots are also read with the described gain steps taken out,
by the running product of the ``gain_inverse`` fields that the boundary dump
gives for every carrier pass, as the readout does (tracking unit datasheet,
section 6.5).

The regenerated channel is confirmed by a least-squares fit of both path
gains to the capture. Blocks start at the first pass that adds after the
integer word (tracking unit datasheet, section 7.3), taken from the lock
states of the run. Each block is printed beside the register readings that
fall on it. The script fails when a reading lies further from the reference
on the block's own pilots, with the described steps taken out, than the
accuracy of the tracking unit datasheet
(1 % plus 32 LSB), or when no reading falls on a block. The command is
``python dv/model/doppler_readout.py build/tests/top_2k_doppler_readout_45 --hertz 45``,
and ``--spec`` or ``--level`` prints the loop model's table instead.

The results on top_2k_doppler_readout_45 (seed 1) are listed below. The
regenerated path ratio lies within 0.16 % (median) of the fit, and the
first pass that adds is that of symbol 21.

.. table:: Readout of top_2k_doppler_readout_45 by pilot source

   ==========================  ===============  ===============  ===============
   Source                      To symbol 276    To symbol 532    To symbol 788
   ==========================  ===============  ===============  ===============
   True channel                938 (51.1 Hz)    844 (46.0 Hz)    680 (37.1 Hz)
   Model pilots                934 (50.9 Hz)    847 (46.2 Hz)    681 (37.1 Hz)
   Block pilots                1,211 (66.0 Hz)  1,211 (66.0 Hz)  1,319 (71.9 Hz)
   Block estimates             1,320 (71.9 Hz)  1,149 (62.6 Hz)  1,190 (64.9 Hz)
   Block pilots, gain undone   933 (50.9 Hz)    840 (45.8 Hz)    678 (37.0 Hz)
   Model pilots, block gain    1,225 (66.8 Hz)  1,218 (66.4 Hz)  1,325 (72.2 Hz)
   Block pilots, steps out     1,027 (56.0 Hz)  817 (44.5 Hz)    733 (39.9 Hz)
   DOPPLER register            1,029            819              730
   ==========================  ===============  ===============  ===============

The block computes the specified readout of its own pilots, with the
described steps taken out, within 3 LSB. The channel of the run reads within
the limit of a reading in every block, and the model's pilots, which carry
the noise and the inter-carrier interference of the capture, read within 8
LSB of it. The block's pilots differ from the model's by a real gain per
symbol, which the tuner AGC and the in-band gain of the front end set
(front-end datasheet, sections 4.5 and 4.7). Over the run it spans −6.9 to
+9.2 dB about its median, 3.3 dB rms, and moves against the pilot level
(correlation −0.77 between the two in dB). Taken out of the block's pilots,
it gives the model's readings, and put on the model's pilots, it gives the
readings of the unscaled sums (1,211, 1,211 and 1,317 before the gain
factors of section 6.5).

After the described steps are taken out, the gain left over the model is
0.59 dB rms from the first lock at symbol 61 to symbol 277 and 0.55 dB rms
from symbol 533 on. Before the first lock the gain is not held, so it moves
by about 0.5 dB a symbol with no descriptor. In the locked period the
remainder comes from three tuner word changes of 7.8, −6.4 and 7.3 dB (at
symbols 251, 283 and 732), each described as a 6.0 dB step, because the
front end limits the description of a tuner change to its step table.
Taking that remainder out too gives 933, 840 and 678, the readings with the
gain undone.

The script was also run on the capture of top_2k_doppler_readout_100 with
the gain factors, and on those of top_2k_doppler_readout_180 and
top_8k_doppler_45 (paths at 0 and 1000 samples) from a long-tier run before
them. The last holds no register reading in its 206 symbols and was read
with ``--avg-log2 7``. The first block of each is listed below with the rms
of the block's gain over the model.

.. table:: First readout block of other captures

   ==========================  ========  ========  ================  ================  ================
   Test                        Gain rms  Register  Block pilots      True channel      Gain undone
   ==========================  ========  ========  ================  ================  ================
   top_2k_doppler_readout_100  3.5 dB    1,711     2,056 (112.1 Hz)  1,911 (104.1 Hz)  1,898 (103.4 Hz)
   top_2k_doppler_readout_180  3.6 dB    3,338     3,343 (182.2 Hz)  3,168 (172.7 Hz)  3,245 (176.9 Hz)
   top_8k_doppler_45           2.5 dB    none      3,368 (45.9 Hz)   3,337 (45.5 Hz)   3,325 (45.3 Hz)
   ==========================  ========  ========  ================  ================  ================

On top_2k_doppler_readout_100 the register reads 1,711, 1,711, 1,787 and
1,787 (93.2 to 97.4 Hz), and all four lie within 1 % plus 32 LSB of the
reference on the block's pilots with the steps out, which gives 1,711, 1,788
and 1,825 for the three blocks. With the gain undone the reference gives
1,898, 1,844 and 1,729. In the run of the 180 Hz capture, later blocks do
not line up with the reference, because it takes every pass after the
integer word while the loops leave out the passes of a fade hold (tracking
unit datasheet, section 7.5), which the dump does not show. The script
reported two of five readings at 180 Hz as departures, and these have not
been traced.

On top_2k_doppler_readout_0 the gain stays within 0.1 dB rms, and every
reading is 0 as the reference gives on the block's pilots.
top_2k_doppler_static has no Rayleigh path to regenerate, and the script has
not been run on its capture.

The loop model has no level control. ``--level`` puts on its pilots the
inverse RMS of the last 16,384 samples, in steps of 1/16 dB at most every 8
windows, which stands for the level control but does not follow its law
exactly. The readings over blocks of 2^8 passes are listed below, with the
share of blocks within the limit of a reading.

.. table:: Loop model readout with and without level steps

   ====================  ==========  ==================  ======  ======  ============
   Channel               True        Pilots              Mean    95 %    Within limit
   ====================  ==========  ==================  ======  ======  ============
   2K static, 15 dB      0           As received         97      336     100 %
                                     With level steps    105     377     100 %
   2K 45 Hz, 30 dB       826         As received         763     1,011   75 %
                                     With level steps    1,133   1,479   33 %
   2K 100 Hz, 30 dB      1,835       As received         1,772   1,982   98 %
                                     With level steps    2,200   2,532   50 %
   2K 180 Hz, 30 dB      3,303       As received         3,205   3,421   100 %
                                     With level steps    3,411   3,651   100 %
   8K 45 Hz, 30 dB       3,303       As received         3,207   3,432   100 %
                                     With level steps    3,671   4,051   95 %
   ====================  ==========  ==================  ======  ======  ============

Note that even without level steps a single block of 2^8 passes reads 45 Hz
in 2K within its limit in only 75 % of the loop model's blocks, because a
block holds only about three cycles of the fade.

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
landed. Rows 33 to 48 were drawn with seed 2 from the files of the logic
that landed after the first draw: the TPS decoder, the tracking loop filter
and channel profile, the impulse-response path of the FFT, the MER
measurement and capture of the equalizer, the lock state machine and
statistics of the control unit, and the set selection of the channel
estimator. No line of the lock state machine or the capture was drawn.

``make mutants`` builds each copy, runs its test and counts a kill only when
the test fails after the copy has built. A row whose waiver column names an
equivalence job (``eqy: dv/mutants/eqy/<id>.eqy``) is instead proved
equivalent to the product, and passes only if the proof does. At most two
rows may be waived with a written reason. Every row names a unit test, the
shortest that catches it, so no row needs a top-level test.

Each row runs against its own test only. A test's ``gen.py`` runs once, in
``build/mutants/inputs/<test>``, and its files are copied to the output folder
of every row of that test, since ``gen.py`` takes no seed. The simulator stops
a row's run at its first error, which already fails the test, so a killed row
ends there and a surviving row runs whole. A copy that does not build is
still found by the build check before the run, and a wall-clock time-out is
still no kill. The proofs start first and the rows of the longest tests next,
so that no long row starts at the end of the run. Each proof runs two of its
partitions at a time (``eqy -j 2``), because one proof of many partitions,
such as row 5, otherwise holds one core for the length of the whole step.

A row's line moves when lines above it change. The runner then takes the
one exact match of the old text within 200 lines of the recorded line, and
``make mutants-relocate`` writes such moves back into the table. Old text
that is absent there, or found twice, is reported as line gone and fails
both.

The rows of the second draw are listed below.

.. table:: Mutant rows 33 to 48

   ===  ===================  ========  ===============================================  ===================  ===========
   Row  File                 Kind      Fault                                            Test                 Result
   ===  ===================  ========  ===============================================  ===================  ===========
   33   cdm_chest_input.sv   control   Continual-pilot test inverted in a count         chest_extent         Killed
   34   cdm_trk_loop.sv      control   Ramp add valid reset to 1                        trk_lock             Killed
   35   cdm_chest_input.sv   control   History-full test inverted                       chest_extent         Killed
   36   cdm_fft_ir.sv        control   Request last flag reset to 1                     fft_ir               Equivalent
   37   cdm_ctrl_stats.sv    control   Statistics window ends one symbol late           ctrl_lock            Killed
   38   cdm_fft_ir.sv        control   Read-back set up in every transform clock        fft_ir               Waived
   39   cdm_trk_profile.sv   control   Guard term of the first base shifted left        trk_timing           Killed
   40   cdm_chest_input.sv   control   Symbol start on any valid cell                   chest_extent         Killed
   41   cdm_eqm_mer.sv       datapath  Noise search one bit past the error sum          eqm_mer              Equivalent
   42   cdm_tps_frame.sv     datapath  Sync word compare inverted                       tps_frames           Killed
   43   cdm_trk_profile.sv   datapath  Centre rounding shift reversed                   trk_timing           Killed
   44   cdm_tps_frame.sv     datapath  Phase mismatch reset to 1                        tps_frames           Killed
   45   cdm_eqm_mer.sv       datapath  Rounding constant subtracted                     eqm_mer              Killed
   46   cdm_trk_profile.sv   datapath  Span rounding constant subtracted                trk_timing           Killed
   47   cdm_chest_input.sv   datapath  Pilot imaginary part cut by 2 bits               chest_echo           Killed
   48   cdm_fft_ir.sv        datapath  Read-back tap count held                         fft_ir               Killed
   ===  ===================  ========  ===============================================  ===================  ===========

Ten rows survived the tests first named by the draw. Five were killed by a
shorter or closer unit test that already existed (rows 37, 39, 43, 46 and 47).
Two were killed by checks added to unit tests from the specification: row 34
by the check in ``trk_lock`` that the loop filter gives one output per error
(tracking datasheet section 7.1), row 44 by the check in ``tps_frames`` that
``phase_mismatch`` is never set without ``frame_sync`` (interface
specification, lock conditions). Row 36 is proved equivalent, because the
last flag is read only with the write valid, which reset and flush clear.
Row 41 is proved equivalent. Its extra loop pass reads the bit past the end
of the error sum, which never sets the noise position. The job checks each
register of the module with the equivalence checker's built-in solver, which
takes the many small partitions of the MER block without a process start
each.
Row 38 is waived. Inside ``cdm_fft`` the impulse-response block sees the
engine's done only while it transforms, so the fault acts only during a
transform. There it sets the read-back tap counter and shifts early, and the
same values are set again when the transform ends. Until the first tap is
read, the early values reach only the bank address while the banks are
disabled and the ``o_ir`` payload while ``o_ir_valid`` is low. No test can
see this, and an equivalence proof would need the memories modelled with
their enable and the payload compared only with valid, which no job does yet.

Rows 57 to 62 were drawn with seed 57 from ``cdm_trk_anchor.sv``, the read-range
anchor of the tracking unit, and committed before they were run. They are
listed below.

.. table:: Mutant rows 57 to 62

   ===  ===================  ========  ===============================================  ===================  ===========
   Row  File                 Kind      Fault                                            Test                 Result
   ===  ===================  ========  ===============================================  ===================  ===========
   57   cdm_trk_anchor.sv    control   Anchor valid after reset or a restart            trk_profile          Killed
   58   cdm_trk_anchor.sv    control   Lower wrap lobe below the range start            trk_profile          Killed
   59   cdm_trk_anchor.sv    control   Absence test with the pre-range added            trk_profile          Killed
   60   cdm_trk_anchor.sv    datapath  Forget on any absence                            trk_profile          Killed
   61   cdm_trk_anchor.sv    datapath  Decision strobe reset to 1                       trk_profile          Equivalent
   62   cdm_trk_anchor.sv    datapath  Range tail past the end of the range             trk_profile          Killed
   ===  ===================  ========  ===============================================  ===================  ===========

Row 61 is proved equivalent. The stray decision after reset finds the
candidate registers at their reset values, which leave the anchor unset. The
job starts both sides from their own state after reset and compares the
outputs over one partition that holds every register of the anchor. The
reading check is taken out of both sides, its move and offset become inputs
that both sides share, and its restart is compared as an output, so the
proof holds for every sequence that the check can give. The same job fails
on the fault of row 57 and on a copy whose reading move subtracts its
offset. The six rows were run on their own with
``scripts/mutants.py run --ids 57 58 59 60 61 62``, and the totals below do
not include them.

Rows 63 to 68 were written by hand over the held gain steps and the pilot
scaling, and committed before they were run. Each names the unit test that
runs that logic.

.. table:: Mutant rows 63 to 68

   ===  ===================  ========  ===============================================  ===================  ===========
   Row  File                 Kind      Fault                                            Test                 Result
   ===  ===================  ========  ===============================================  ===================  ===========
   63   cdm_fe_gain.sv       control   Held steps spaced by 6 windows, not 8            fe_hold              Killed
   64   cdm_fe_gain.sv       control   Outer hold limit never left                      fe_hold              Killed
   65   cdm_fe_gain.sv       datapath  Inverse read from the ratio's table entry        fe_hold              Killed
   66   cdm_chest_input.sv   control   Step two symbols after t left out of pilot A     chest_echo           Killed
   67   cdm_chest_input.sv   datapath  Pilot B scaled by the inverse                    chest_echo           Killed
   68   cdm_fe_agc.sv        control   Window integration of the tuner AGC kept         fe_hold              Killed
                                       after fill
   ===  ===================  ========  ===============================================  ===================  ===========

Row 64 first survived, because a block inside the hysteresis cleared the
hold and the next block stepped. The hold now keeps the wider limit until a
block leaves it, as the front-end datasheet (section 4.5) gives, and the
row is killed. The results above are from ``scripts/mutants.py run --ids
63 64 65 66 67 68`` alone, and the totals below are those of the earlier
full run, which did not include these rows.

Rows 69 to 74 were drawn with seed 24 from ``cdm_eqm_class.sv`` when the CSI
classes of the MER readout landed. They are listed below.

.. table:: Mutant rows 69 to 74

   ===  ==================  ========  ===============================================  ========  ==========
   Row  File                Kind      Fault                                            Test      Result
   ===  ==================  ========  ===============================================  ========  ==========
   69   cdm_eqm_class.sv    control   Zero of a class sum two bits narrower            eqm_mer   Equivalent
   70   cdm_eqm_class.sv    control   Product valid reset to 1                         eqm_mer   Killed
   71   cdm_eqm_class.sv    control   Symbol done on any clock outside a window loop   eqm_mer   Killed
   72   cdm_eqm_class.sv    datapath  Window loop flag reset to 1                      eqm_mer   Killed
   73   cdm_eqm_class.sv    datapath  Operand shift test of zero made strict           eqm_mer   Equivalent
   74   cdm_eqm_class.sv    datapath  Loop kept running after its last result          eqm_mer   Killed
   ===  ==================  ========  ===============================================  ========  ==========

Rows 70 and 72 survived the first run, because neither fault reaches a port.
Both were killed by assertions added to the module, that no class result is
in flight and the window flag is clear while no loop runs (the flag is now
cleared when a loop ends). Rows 69 and 73 are proved equivalent. The zero of
row 69 is widened to the sum it is added to, and a difference of zero gives
a shift of zero on either branch of row 73. Their jobs use the property
checker of the equivalence flow with structural hashing, because the
built-in solver took more than ten minutes over one of the unchanged adders.
The runner of ``make mutants`` was run on rows 41, 45 and 69 to 74, and on
rows 70, 71, 72 and 74 again after the assertions were added.

Rows 75 to 87 were written over the logic of the class views, the lock on
delivery, the anchor's gathering condition and the excuse of erased sync
bytes, and committed before any run. They are listed below.

.. table:: Mutant rows 75 to 87

   ===  ======================  ========  ===============================================  ============  ==========
   Row  File                    Kind      Fault                                            Test          Result
   ===  ======================  ========  ===============================================  ============  ==========
   75   cdm_eqm_class.sv        datapath  Last class left out of the view                  eqm_class     Killed
   76   cdm_eqm_class.sv        datapath  Window result read from the symbol view          eqm_class     Killed
   77   cdm_ctrl_lock.sv        control   LOCKED entered on outer sync alone               ctrl_lock     Killed
   78   cdm_ctrl_lock.sv        control   LOCKED left on loss of outer sync alone          ctrl_lock     Killed
   79   cdm_outer.sv            control   Delivery start never set                         outer_stream  Killed
   80   cdm_outer.sv            control   Delivery status kept through a loss of sync      outer_stream  Killed
   81   cdm_trk_profile.sv      control   Anchor decided before the extent hold gathers    trk_profile   Killed
   82   cdm_outer_sync.sv       control   No missed sync byte excused                      outer_stream  Killed
   83   cdm_outer_sync.sv       control   Excuse without its limit                         outer_stream  Killed
   84   cdm_vit.sv              control   Pair counted as erased with one erased bit       vit_stream    Killed
   85   cdm_vit.sv              control   Erase margin after a run set to zero             vit_stream    Killed
   86   cdm_outer_rs_syn.sv     control   Codeword with erased bytes never failed          outer_stream  Killed
   87   cdm_outer_forney.sv     datapath  Byte flag taken around the deinterleaver         outer_stream  Killed
   ===  ======================  ========  ===============================================  ============  ==========

Rows 75, 76 and 81 to 87 were run with ``scripts/mutants.py run --ids``
when they were written, and rows 49 to 52 and 69 to 76 again after the
named widths and the corr_index stage were put into ``cdm_trk_dop.sv`` and
``cdm_eqm_class.sv``, with the same results as before. Rows 77 to 80 were
first run by ``make mutants`` in a clean-clone run of ``bash .ci/run`` on the
merged tree. Row 80 survived there, because ``outer_stream`` checked only
that the delivery status never stands without sync. The test now also checks
that it rises no sooner than one packet of input after the rise of sync, and
``scripts/mutants.py run --ids 79 80`` killed both rows.

Rows 100 to 102 were drawn from ``cdm_chest_extent.sv``, the extent hold of
the channel estimator, and committed before they were run. Each was run
alone with ``scripts/mutants.py run --ids`` and killed. They are listed
below.

.. table:: Mutant rows 100 to 102

   ===  ======================  ========  ===============================================  ============  ==========
   Row  File                    Kind      Fault                                            Test          Result
   ===  ======================  ========  ===============================================  ============  ==========
   100  cdm_chest_extent.sv     control   Union's first edge moved the wrong way           chest_extent  Killed
   101  cdm_chest_extent.sv     datapath  2K and 8K centre scaling swapped                 chest_extent  Killed
   102  cdm_chest_extent.sv     datapath  Measured reach taken as offset minus width       chest_extent  Killed
   ===  ======================  ========  ===============================================  ============  ==========

Rows 103 and 104 were written by hand over the move of outer sync to
another phase in ``cdm_outer_sync.sv``. Rows 105 to 107 were drawn over the
lines of the estimator changed since the previous draw, and rows 108 to 115
over those of the tracking unit. Every row was committed before it was run
with ``scripts/mutants.py run --ids``. They are listed below.

.. table:: Mutant rows 103 to 115

   ===  ======================  ========  ===============================================  ===================  ================
   Row  File                    Kind      Fault                                            Test                 Result
   ===  ======================  ========  ===============================================  ===================  ================
   103  cdm_outer_sync.sv       control   Sync byte passed again at a move at the kept     outer_stream         Killed
                                          position
   104  cdm_outer_sync.sv       control   Moved-phase doubt cleared by a move at the kept  outer_stream         Killed
                                          position
   105  cdm_chest_extent.sv     control   Narrower set taken at an equal set               chest_extent         Killed
   108  cdm_trk_read.sv         control   Last flag of the difference stage reset to 1     trk_reading          Equivalent
   109  cdm_trk_profile.sv      control   Held window never marked valid                   trk_profile          Killed
   110  cdm_trk_loop.sv         control   Re-acquisition settle count runs up              trk_loops_reacquire  Killed
   111  cdm_trk_profile.sv      control   Gathering ends one profile late                  trk_profile          Killed
   112  cdm_trk_dop.sv          datapath  Mantissa part with its top bit set               trk_doppler          Killed
   113  cdm_trk_dop.sv          datapath  Sum started on any weighted lane                 trk_doppler          Killed
   114  cdm_trk_dop.sv          datapath  Lag product strobe reset to 1                    trk_doppler          Equivalent
   115  cdm_trk.sv              datapath  Reading-move wait set by reset and restart       trk_status           Killed
   ===  ======================  ========  ===============================================  ===================  ================

Rows 106 and 107 were drawn over the estimator's turn of each cell by the
common phase and left the table when that turn was taken back (design review
Y19), because their lines were gone. Row 106, a negated pilot cast two bits
narrower, had survived the first five scenarios of ``chest_echo``, which
never turn a pilot of half full scale or more. The sixth scenario, added for
it, receives the echo channel at three times the unit level, which puts many
pilots past half full scale without clipping a cell, and stays in the test.
Row 107 had been proved equivalent.

Row 114 is proved equivalent. The stray strobe after a reset or flush
multiplies the pass mantissas and adds the exponents as the reset left them,
which gives the lag factors their own reset values again. The job takes the
pass factors, the strobes and the lag products out of the matching, compares
each pass factor as an added output, and proves those outputs together with
the step product and the lag factors in one partition. Signal correspondence
over four clocks shows the pass factors of both sides equal, which makes the
two products of each lag one term, and the whole job finishes in under 90 s.

Row 108 is proved equivalent under the tap and move gaps that the tracking
datasheet states (sections 6.3, 6.6 and 6.7). The stray last flag ends a pass
five clocks after a reset, clear or restart of the reading check, and the end
of the pass clears the gathered taps, the count of profiles, the sum of rule
moves and the busy flag. Only a tap, a rule move or a restart that reached
the check within those clocks would be lost, and the unit never presents
one there.

* After reset, flush, a timing report or an integer word the check gathers
  only while an anchor is held. The anchor is first set on the profile that
  ends the gathering of edges, and the first profile after the clear only
  records its peak. A reset or clear also empties the tap pipeline of the
  scan, so the first tap reaches the check eight clocks later at the
  earliest.
* A rule move of the anchor is decided four clocks after the last tap of a
  profile, once a profile. A restart is a move of the check at the end of a
  candidate pass, which starts six clocks after the last tap and lasts more
  than 70 clocks. The next tap and the next rule move belong to the next
  profile, which the FFT reads back only after a new request of 569 or 2,273
  beats, at most one per 32 clocks, and its inverse transform (FFT
  datasheet, sections 6.1 to 6.3). That is more than 18,000 clocks later.

The job sees the check through a model (``dv/mutants/eqy/cdm_trk_read_gap.sv``)
that drops a tap in the six clocks after a reset, clear, restart or rule
move, a rule move on the clock of a tap or in the three clocks after one, a
restart on the clock of a tap or in the five clocks after one, and a restart
or rule move in the six clocks after any of these events. The gather
registers, the profile end delay, the move strobes and their sum, the valid
flags of the candidate pass and the outputs are proved in one partition by
induction at depth 16, and the candidate datapath in partitions of its own.
The job finishes in about 4 minutes with 2 jobs (``scripts/mutants.py run
--ids 108``), and it fails on a copy whose gathered total adds one.

Row 38 is proved equivalent. The copy loads the read-back scale and clears
the tap counter on every clock of the transform state, where the product
does so on the done strobe only. cdm_fft drives the strobe with the engine's
done gated by the transform state (FFT datasheet, sections 6.3 and 6.5), and
the proof model (``dv/mutants/eqy/cdm_fft_ir_done.sv``) passes it the same
way, presents the tap payload as zero while its strobe is low and compares
the bank ports only where an enabled bank acts on them. The job takes about
9 minutes, most of it one partition for the property-directed solver.

Rows 115 and 116 to 127 were drawn over the lines that the reading check,
the profile scan, the common phase, the pilot phase and the re-acquisition
wait changed, with seed 20261226, and committed before they ran. Row 115 of
the earlier table left it, because the re-acquisition wait it mutated moved
into cdm_trk_reacquire under other names, and its number is not reused. Row
94 follows its statement to the realigned line of the reworked pilot phase.
Rows 121 and 123 are proved equivalent: an equal tap power keeps the same
peak, and the loop bound past the last wait stage writes an index outside
the array, which the language drops (the job keeps the arrays as registers,
because memory inference would wrap that write). Row 118, the range-end
term of the window fit, survives trk_profile. It can only change the fit
after a move of the reading check, which trk_profile does not make, and
bounded searches with the check's offsets found no trace up to 51 clocks. It
is waived with that reason, and row 38, proved now, no longer needs its
waiver. The rows of chest_pilot_phase ran again after its testbench was
fixed (design review, finding Y30).

.. table:: Mutant results (make mutants)

   ==============================  ========
   Outcome                         Rows
   ==============================  ========
   Killed by a test                96
   Proved equivalent               23
   Waived with a reason            2
   Surviving                       0
   ==============================  ========

The waived rows are 27 (an equivalent bank mapping) and 118, each with its
reason in the table. The table above counts the 121 rows of the run of ``make
mutants`` with 2 jobs in a clean-clone run of ``bash .ci/run`` on this tree.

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
   Two Rayleigh paths at 0 and 250 samples, 100 Hz,    Lock at 70.1 held    Lock held     top_2k_rayleigh_100
   2K 16-QAM 1/2 at 30 dB C/N                          44.0 symbols, 145    300
                                                       packets, none        symbols, 1 %
                                                       flagged              flagged
   Phase noise of 20 Hz linewidth, 2K 16-QAM 1/2 at    No lock in 150       Reported      top_2k_phase_noise
   30 dB C/N                                           symbols, 214
                                                       packets, none
                                                       flagged
   Two Rayleigh paths at 446 Hz, 1/(2·Ds·Ts), 2K       No lock in 150       Lock          top_2k_rayleigh_nyquist
   16-QAM 1/2 at 30 dB C/N (section 4.1)               symbols, 97          reported,
                                                       packets, 12          12 packets,
                                                       correct, 85 flagged  none wrong
   Window shift with paths at 40 and 501 samples (R1)  2016, unchanged      Unchanged     top_2k_r1
                                                       over 30 symbols
   Capture of kinds 0, 1 (twice) and 2 against the     Word for word        Equal         top_2k_capture
   boundary streams
   C/N at a post-Viterbi BER of 2·10^-4, 2K 64-QAM     17.20 against 17.20  0.3 dB        top_2k_sensitivity
   2/3 guard 1/4, block against the reference model    dB, −0.002 dB
   on the same capture (section 7.2)
   ==================================================  ===================  ============  =======================

The rows of top_2k_rayleigh_100, top_2k_phase_noise and
top_2k_rayleigh_nyquist were measured by ``make test`` with only that test
named, with the tests of section 7.3.
The ADC samples of top_2k_rayleigh_nyquist were the same, over the first
1,390,736, as those of the tree before the channel gained its switched paths
and tuner oscillator, so the change of its figures does not come from the
channel.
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
   top_2k_rayleigh_100  70.0        0.0073        0.89 ppm    No violation. Fails on the hold of
                                                              300 symbols (section 7.3)
   ===================  ==========  ============  ==========  =====================================

Rayleigh paths and phase noise add no declared offset, so where they lock the
carrier loop's following of the channel's common phase counts as residual.

The acquisition tests through a 0 dB static echo gave the figures below
(``make test`` with each name in ``TESTS``), with the echo delay in samples
and the times in symbols from the start of the run. Every packet delivered was correct and none was flagged, and the
reference receiver decoded every capture of a test that passed. The 8K points
other than 0.9 Ng were not run.

.. table:: Acquisition through a 0 dB echo, 30 dB C/N

   ===================  ==========  ============  ==========  ========================================
   Test                 Delay       First packet  First lock  Result
   ===================  ==========  ============  ==========  ========================================
   top_2k_acq_echo_050  256         31.3          59.1        Passes
   top_2k_acq_echo_060  307         31.3          59.1        Passes
   top_2k_acq_echo_070  358         29.2          59.1        Passes
   top_2k_acq_echo_080  410         29.2          59.1        Passes
   top_2k_acq_echo_090  461         29.2          59.1        Passes
   top_2k_acq_echo_095  486         39.7          69.1        Passes
   top_2k_acq_echo_460  460         None          None        Fails, LOOP at symbol 200, 82 correct
                                                              packets after symbol 160
   top_8k_acq_echo_090  1843        23.5          56.1        Passes
   ===================  ==========  ============  ==========  ========================================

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

7.3 Lock through fading channels
--------------------------------

``make test TESTS=tb_channel`` gave the channel model figures below. Each is
compared with its tolerance in the test (testbench description, section
2.4).

.. table:: Channel model checks

   ===========================================  ==============================  ===============
   Check                                        Measured                        Tolerance
   ===========================================  ==============================  ===============
   Rayleigh autocorrelation against J0          0.020 at fd·τ = 0.4, imaginary  0.05
                                                part 0.034
   Wiener phase variance over 10 samples        1.0023 of 2π·Δf·τ, mean step    ±5 %,
                                                −4.1·10^-5 rad                  3·10^-3 rad
   Tuner offset at 100 ppm in 8K, measured on   0.81920 against 0.81920         10^-3 spacings
   the IF against declared                      spacings
   The same with the IF locked to the ADC       0.00000 spacings                10^-3 spacings
   ===========================================  ==============================  ===============

The lock-hold tests gave the figures below, each from ``make test`` with the
test's name in ``TESTS``, on seed 1 and with the tracking unit as it stood
before the narrow tracking set and the locked detector filter of the tracking
datasheet (sections 7.2 and 7.4) reached the RTL. Times are in symbols of the
test's mode from the start of the run. The residuals are the largest that the
lock invariant checker saw while ``o_lock`` was high, and no test broke the
invariant.

.. table:: Lock through Doppler, phase noise, SFN paths and the tuner oscillator

   ====================  ============  ============  ==================  =================  =========  ======
   Test                  First lock    Held          Loop locks at the   Packets            Carrier    Result
                                                     fall                                   residual
   ====================  ============  ============  ==================  =================  =========  ======
   top_2k_rayleigh_100   70.1          44.0 of 300   Carrier clear       145, none flagged  0.0073     Fails
   top_2k_doppler_180    None in 150   None          Carrier clear       3, all flagged     None       Fails
   top_8k_doppler_45     None in 100   None          Carrier and timing  563, 14 flagged    None       Fails
                                                     clear
   top_2k_lorentz_2hz    59.2          1.9 of 300    Carrier clear       119, none flagged  0.0033     Fails
   top_8k_lorentz_2hz    59.1          21.0 of 60    Carrier clear       557, none flagged  0.0076     Fails
   top_2k_sfn_on         59.0          See below     All set             268, 3 flagged     0.0005     Fails
   top_8k_sfn_on         56.0          See below     All set             710, 4 flagged     0.0020     Fails
   top_2k_sfn_off        59.3          See below     All set             270, 4 flagged     0.0024     Fails
   top_8k_tuner_p100     56.3          30.0 of 30    None                221, none flagged  0.0017     Passes
   top_8k_tuner_m100     56.3          30.0 of 30    None                221, none flagged  0.0011     Passes
   ====================  ============  ============  ==================  =================  =========  ======

In the SFN tests the echo was switched at symbol 69.0 in 2K and 66.0 in 8K.
With the read range anchored on the earliest held path (tracking datasheet,
section 6.6), ``o_lock`` fell 5.6 symbols after the 2K switch-on and returned
10.6 symbols after it, and the locked period from symbol 79.6 to 109.0
delivered 97 packets against the 106 required (``make test`` with
top_2k_sfn_on and top_2k_sfn_off in ``TESTS``). Before the anchor ``o_lock``
fell 4.1 symbols after the switch-on in 2K and 5.2 symbols after it in 8K,
and did not return within the 40 symbols watched in 2K and the 30 in 8K, and
a probe run of top_2k_sfn_on that watched 150 symbols saw no packet after
symbol 73. The 8K test has not been run with the anchor. After the
switch-off ``o_lock`` fell 4.4 symbols after the switch and returned at
symbol 76.2, and the period from 76.2 to the end at 109.0 delivered 105
packets against the 119 required, with and without the anchor. The shortfall
in both 2K tests fits the Forney fill after the outer decoder lost sync
(known issues, section 1.1). With the echo delay at 460 samples in place of
461, top_2k_sfn_off never acquired before the 2K sub-bands of the integer
search were widened (acquisition datasheet, section 6.1).

The checks of the path switch class (testbench description, section 5) were
then run on the tree that carried the registers of the centroid reading, the
profile fit, the pilot phase run and the outer sync hold, but none of the
designs behind them, with the firmware model writing the reset
``phase_run`` beside the pilot seed. Each test ran alone through the runner
of ``make test`` (``dv/run_tests.py`` with the test's name), seed 1, on a
loaded machine. Times are wall times of the simulator. The removed symbol
tests ran with a bound of 7 codewords past those of the removed symbol, before
it was taken from the outer decoder datasheet (23).

.. table:: Switch, removed symbol, fade and reading tests before the designs

   =====================  ====================================================================  ======  ======
   Test                   Figures                                                               Time s  Result
   =====================  ====================================================================  ======  ======
   top_2k_sfn_on          o_lock low 8.75 symbols, 6.06 of them with every window fitting, 5    424     Fails
                          windows with the path outside, 29 packets lost, 118 packets in 40
                          symbols against 146
   top_2k_sfn_off         o_lock low 7.50 symbols with every window fitting, 29 packets lost,   285     Fails
                          3 flagged outside the 12 symbols
   top_2k_echo_ng_on      o_lock low 19.94 symbols, 6.44 of them with every window fitting,     469     Fails
                          pilot phase lost, 36 flagged outside the 12 symbols, 66 packets lost
   top_2k_pre_echo_on     Every window fits, o_lock high, no packet flagged or lost             384     Passes
   top_2k_weak_echo_on    Every window fits, o_lock high, no packet flagged or lost             379     Passes
   top_2k_symbol_removed  20 packets missing where the removed symbol carries 13 codewords,     424     Fails
                          10 not correct past them, pilot phase lost, o_lock low 25.6 symbols
   top_8k_symbol_removed  173 packets missing where the removed symbol carries 31 codewords,    1650    Fails
                          125 not correct past them, pilot phase lost, o_lock low 9.4 symbols
   top_2k_flat_fade       90 packets lost, o_lock low 24.9 symbols, no restart of acquisition   516     Fails
                          or of the outer decoder
   top_2k_reading_250_0   EXTENT.span 433 for paths 250 apart (P − 250 is 432), every window    561     Fails
                          with a path outside, no packet after the switch
   top_2k_reading_three   EXTENT.span 434 for paths 500 apart, every window with a path         359     Fails
                          outside, no packet after the switch
   top_2k_reading_250_m6  EXTENT.span 433 for paths 250 apart and every window with the first   155     Fails
                          path outside, while o_lock stays high and no packet is flagged, the
                          path being 6 dB down at QPSK 1/2
   top_2k_reading_250_p6  EXTENT.span 435 for paths 250 apart, every window with a path         189     Fails
                          outside, no packet after the switch
   top_2k_reading_512_0   EXTENT.span 172 for paths 512 apart (P − 512 is 170), every window    253     Fails
                          with a path outside, no packet after the switch
   =====================  ====================================================================  ======  ======

The failures are those that the four design changes address. Neither 8K path
switch test, nor top_2k_reading_461_m6, top_2k_reading_461_0,
top_2k_reading_461_p6, top_2k_reading_512_m6 and top_2k_reading_512_p6 were
run with these checks. With the outer decoder
model of the outer decoder datasheet, section 3, ``make test-model`` passes,
and tx_model_loopback and top_2k_stats, which decode their captures with it,
pass too.

The removed symbol tests were then given the bound of the outer decoder
datasheet counted from packet 0, as the testbench description (section 5)
gives it, and were run with the path switch, fade and reading sweep tests on
the RTL before the pilot-phase move (design review, finding Y14) through the
runner of ``make test``, seed 1, at most two
tests at a time on a loaded machine. The figures are listed below, with times in symbols after
the change and wall times of the simulator.

.. table:: Switch, removed symbol, fade and reading tests with the bound counted from packet 0

   =====================  ====================================================================  ======  ======
   Test                   Figures                                                               Time s  Result
   =====================  ====================================================================  ======  ======
   top_2k_sfn_on          o_lock low 4.09 symbols, 5 windows with the path outside, 29          301     Passes
                          flagged, none outside the 12 symbols, 148 packets against 146
   top_8k_sfn_on          o_lock low 4.09 symbols, 5 windows with the path outside, 86          1020    Passes
                          flagged, none outside the 12 symbols, 444 packets against 442
   top_2k_sfn_off         o_lock high, every window fits, 25 flagged, 6 of them outside the     289     Fails
                          12 symbols, 148 packets against 146
   top_2k_echo_ng_on      o_lock low 4.10 symbols, 5 windows with the path outside, 127         197     Fails
                          flagged, 71 of them outside the 12 symbols
   top_8k_echo_ng_on      o_lock low 4.10 symbols, 5 windows with the path outside, 316         1083    Fails
                          flagged, 142 of them outside the 12 symbols
   top_2k_pre_echo_on     Every window fits, o_lock high, no packet flagged or missing          173     Passes
   top_2k_flat_fade       o_lock low 6.10 symbols, 81 flagged, none missing, 148 packets        254     Passes
                          against 146, no restart
   top_2k_symbol_removed  1 packet missing against 2, decoded bits right from 15.12 symbols,    298     Passes
                          packet 0 is codeword 87, the first correct codeword 98 (packet 0 +
                          11, limit 17), 20 codewords not correct past the removed symbol's
                          against 23
   top_8k_symbol_removed  20 packets missing against 21, decoded bits right from 14.00          838     Fails
                          symbols, packet 0 is codeword 1490, the first correct codeword 1512
                          (packet 0 + 22, limit 17), 197 codewords not correct past the
                          removed symbol's against 23
   top_2k_reading_250_m6  Anchor move 42.93 symbols after the last jump (wait 66), EXTENT.span  300     Passes
                          251 for paths 250 apart, 24 windows fit, o_lock high, 6 codewords
                          correct, none flagged or missing
   top_2k_reading_250_0   Anchor move after 40.93 symbols, EXTENT.span 251, 24 windows fit,     222     Passes
                          o_lock high, 6 codewords correct, none flagged or missing
   top_2k_reading_250_p6  Anchor move after 36.94 symbols, EXTENT.span 251, 24 windows fit,     357     Passes
                          o_lock high, 6 codewords correct, none flagged or missing
   top_2k_reading_461_m6  Anchor move after 44.26 symbols, EXTENT.span 462 for paths 461        362     Passes
                          apart, 24 windows fit, o_lock high, 5 codewords correct
   top_2k_reading_461_p6  Anchor move after 36.93 symbols, EXTENT.span 462, 24 windows fit,     390     Passes
                          o_lock high, 6 codewords correct
   top_2k_reading_512_0   Anchor move after 10.26 symbols, EXTENT.span 513 for paths 512        302     Passes
                          apart, 24 windows fit, o_lock high, 6 codewords correct
   top_2k_reading_512_p6  Anchor move after 36.93 symbols, EXTENT.span 513, 24 windows fit,     310     Passes
                          o_lock high, 6 codewords correct
   top_2k_reading_three   Anchor move after 36.92 symbols, EXTENT.span 501 for paths 500        409     Passes
                          apart, 24 windows fit, o_lock high, 6 codewords correct
   =====================  ====================================================================  ======  ======

In the run of ``make test-long`` on this tree, with the pilot-phase move,
top_8k_symbol_removed has its decoded bits right from 12.00 symbols after the
removal, packet 0 at codeword 1451, 4 codewords not correct from packet 0 +
17 on and 157 past the removed symbol's, and still fails.
top_2k_symbol_removed has packet 0 at codeword 86 and every codeword from
packet 0 + 17 on correct. Both keep the pilot phase and hold o_lock low 6.00
symbols. top_2k_echo_ng_on flags 129 packets, 73 outside the 12 symbols, and
top_8k_echo_ng_on 314, 139 outside. The other tests of the table give the
figures above.

In 2K the first correct codeword falls exactly where the table of events of
section 3.4 of the outer decoder datasheet puts it for packet 0 at codeword
87 (g = 1, so m = 11). In 8K the same table gives codeword 1506 (g = 6,
m = 16), and codewords 1507 to 1511 are still missing or flagged, although
no decoded bit is wrong from packet 0 on. No document bounds the time from
the removal to the first right bits. top_2k_reading_461_0,
top_2k_reading_512_m6 and top_2k_weak_echo_on were not run in this pass.

The first correct packet of top_2k_lorentz_2hz came 29.2 symbols after
reset, inside its limit of 140. The reference receiver decoded 294 packets
of each tuner capture with none wrong. The sampling residual stayed below
0.9 ppm in every test that locked.
7.4 MER readouts against the true MER
-------------------------------------

The true-MER tests were first run with ``make test`` and the test's name in
``TESTS``, on the RTL before the estimate noise correction of the
equalizer datasheet (section 6.8), with the ``EST_NOISE`` registers not
written. The figures below are the readout less the true MER of the same
symbols (section 4.5). The model's corrected readout is the model's MER plus
its own C_s, which was 0.535 dB (2K) and 0.531 dB (8K) on the flat channels,
where the extent selects the Nu/16 set, and 1.324 dB (2K) and 1.297 dB (8K)
through the echo, where it selects the Nu/4 set.

.. table:: MER_AVERAGE and NOISE_VAR against the true figures

   =======================  ======  =========  =========  ===========  ================  ==========
   Test                     C/N     True MER   MER_AVG    MER_AVG      Model corrected   NOISE_VAR
                            (dB)    (dB)       (dB)       minus true   minus true        minus true
   =======================  ======  =========  =========  ===========  ================  ==========
   top_2k_true_mer          40      39.64      39.06      −0.58        −0.03             +0.58
   top_2k_true_mer          35      34.61      33.98      −0.62        −0.04             +0.62
   top_2k_true_mer          30      29.69      29.19      −0.51        +0.03             +0.51
   top_2k_true_mer          25      24.71      24.18      −0.53        −0.01             +0.51
   top_2k_true_mer          20      19.67      19.11      −0.57        +0.01             −0.04
   top_8k_true_mer          40      39.67      39.10      −0.57        −0.03             +0.57
   top_8k_true_mer          35      34.68      34.18      −0.50        +0.04             +0.49
   top_8k_true_mer          30      29.69      29.14      −0.55        −0.01             +0.55
   top_8k_true_mer          25      24.71      24.18      −0.53        0.00              +0.52
   top_8k_true_mer          20      19.73      19.15      −0.58        0.00              −0.01
   top_2k_true_mer_echo     40      42.62      41.26      −1.36        −0.11             +1.35
   top_2k_true_mer_echo     35      37.60      36.38      −1.23        −0.05             +1.23
   top_2k_true_mer_echo     30      32.73      31.69      −1.04        −0.01             +1.04
   top_2k_true_mer_echo     25      27.72      26.84      −0.88        −0.04             +0.88
   top_2k_true_mer_echo     20      22.66      22.30      −0.36        −0.01             +0.29
   top_8k_true_mer_echo     40      42.64      41.44      −1.20        +0.02             +1.20
   top_8k_true_mer_echo     35      37.68      36.52      −1.16        0.00              +1.16
   top_8k_true_mer_echo     30      32.72      31.67      −1.04        −0.01             +1.05
   top_8k_true_mer_echo     25      27.70      26.90      −0.80        0.00              +0.80
   top_8k_true_mer_echo     20      22.72      22.38      −0.34        +0.01             +0.28
   top_2k_true_mer_16qam    30      29.68      29.11      −0.57        −0.04             +0.57
   top_2k_true_mer_qpsk     25      24.68      24.16      −0.52        +0.01             +0.48
   =======================  ======  =========  =========  ===========  ================  ==========

NOISE_VAR is given as noise below the channel power, so a positive value is
a noise read too high. Every MER readout misses the 0.3 dB limit by the
estimate noise that the correction is to remove, and so does NOISE_VAR
except at 20 dB C/N, where the decision bias offsets it. The six tests are
listed in ``dv/known_failures.txt`` as measured then. The model's corrected
readout lies within 0.11 dB of the true MER at every point, which shows that
the rule of section 6.8 of the equalizer datasheet removes the loss for the
model's estimator. Adding C_s to the block's readouts would leave 2K and 8K
on the flat channel within 0.09 dB, but through the echo +0.28, +0.44 and
+0.96 dB (2K) and +0.26, +0.50 and +0.96 dB (8K) at 30, 25 and 20 dB C/N,
because the decision bias grows in a frequency-selective channel, and
NOISE_VAR would read 0.57 dB (2K) and 0.54 dB (8K) low at 20 dB C/N on the
flat channel, because it carries no decision-bias correction. These three
figures are reasoned from the table, not measured.

After the estimate noise correction, the renumbered sets and the firmware's
``EST_NOISE`` loading were merged, ``top_2k_true_mer`` and ``top_2k_mer`` were
run again on the same seeds, by the simulator command of ``make test`` and
then each test's ``check.py``, with the model selecting its set by the new
reset thresholds. The readout now carries C_s of set 0 (0.383 dB), and the
readout-against-model check adds the model's own C_s. The figures are listed
below.

.. table:: Readouts after the estimate noise correction (2K 64-QAM 2/3, flat)

   ========  ========  =========  ==========  ===============  ==========  ============
   C/N (dB)  True MER  MER_AVG    MER_AVG     Model corrected  NOISE_VAR   MER_AVG
             (dB)      (dB)       minus true  minus true       minus true  minus model
   ========  ========  =========  ==========  ===============  ==========  ============
   40        39.64     39.61      −0.02       −0.01            +0.02       −0.01
   35        34.61     34.56      −0.05       0.00             +0.06       −0.04
   30        29.69     29.72      +0.03       +0.03            −0.03       0.00
   25        24.71     24.72      +0.01       0.00             −0.03       +0.01
   20        19.67     19.62      −0.05       +0.02            −0.53       −0.07
   ========  ========  =========  ==========  ===============  ==========  ============

MER_AVERAGE meets the 0.3 dB limit against the true MER at every point, and
``top_2k_mer`` passes against the corrected model. NOISE_VAR misses it at 20
dB C/N by 0.53 dB, because the noise variance carries no decision-bias
correction, so ``top_2k_true_mer`` stays listed.

``top_2k_true_mer_qpsk`` and ``top_2k_true_mer_echo`` were run again the same
way. QPSK at 25 dB C/N now reads 24.70 dB against a true 24.68 dB (+0.02 dB),
NOISE_VAR −0.06 dB, and passes. Through the 2K echo (Nu/4 set, C_s 1.324 dB)
the readout lies −0.02, +0.11, +0.28, +0.44 and +0.97 dB from the true MER at
40, 35, 30, 25 and 20 dB C/N, and NOISE_VAR +0.02, −0.11, −0.28, −0.44 and
−1.03 dB, while the model's corrected readout stays within 0.11 dB. The
misses at 25 and 20 dB are the decision bias of the frequency-selective
channel, as reasoned above. The 8K, 16-QAM and per-carrier true-MER tests
and ``top_8k_ir_drops`` have not been run since the correction and
``IR_DROPS`` were merged.

``top_2k_true_carrier_mer`` gave the per-carrier figures below over 256
symbols (symbols 62 to 317 at 35 dB and 325 to 580 at 20 dB), on the 1,643
measured carriers. The flags matched the carriers that hold data cells.

.. table:: Per-carrier MER against the true per-carrier MER

   ==========  ===========  ===============  ===========  ===========  ==============  ==============
   C/N (dB)    Mean true    Readout minus    Comb,        Comb, true   Spread, block   Spread, model
               (dB)         true, mean       readout      (dB)         rms, worst      rms, worst
   ==========  ===========  ===============  ===========  ===========  ==============  ==============
   35          34.67        −0.57            +0.01        +0.01        0.59, −1.36     0.16, −0.83
   20          19.68        0.00             −0.01        −0.01        0.21, +0.75     0.16, −0.95
   ==========  ===========  ===============  ===========  ===========  ==============  ==============

The readout's mean misses the limit at 35 dB by the estimate noise. At 20 dB
the missing decision bias and estimate noise corrections happen to cancel.
The scattered-pilot carriers read as the others at both points, so there is
no comb. The worst single carriers of the model sit at the band edges
(carriers 1701 and 1703), where the equalizer datasheet gives the offset of
the one-sided windows.

The block's own noise floor shows at the 40 dB point of
``top_8k_true_mer_echo`` (``make test-long``), where the check prints it on
its ``block_floor`` line. MER_AVERAGE read 42.50 dB against a true MER of
42.64 dB, 0.14 dB low against the 0.3 dB limit, which puts the block's floor
at 57.4 dB. At 25 and 20 dB C/N the same run read +0.50 and +0.95 dB above the
true MER, as ``dv/known_failures.txt`` gives. ``top_2k_true_mer_echo6``
(``make test-long``) read within −0.05 to +0.07 dB of the true MER at 30 and
25 dB C/N and +0.72 dB above it at 20 dB, with NOISE_VAR 0.99 dB low there.

``top_8k_ir_drops`` locked at symbol 56.2, received 12 profiles in the 24
symbols after lock and 12 in the 24 after the soft reset and relock at symbol
138, one every second symbol as the estimator datasheet gives, and delivered
399 correct packets. Its three reads of ``IR_DROPS`` answered PSLVERR,
because the register is not yet in the RTL, so the test is listed in
``dv/known_failures.txt``.
