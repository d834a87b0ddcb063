==============================
Chertsey-DEMOD Code Coverage
==============================

1. Method
=========

Line and branch coverage of the RTL and the cover points of the verification
plan are measured in Verilator 5.052, because the simulator counts no line
or branch. ``make coverage`` is the last step of ``make ci``. It runs
``scripts/coverage.py`` on the tests of ``dv/coverage_tests.txt``
(section 1.2). Each unit test is built in ``build/cov/<test>`` and the
top-level testbench once, from ``dv/top/cdm_top.f``, in ``build/cov/top``,
each with::

   verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
     --top-module tb dv/coverage.vlt --output-split 5000 --output-split-cfuncs 500 \
     --output-groups 32 -f <file list> -Mdir <build folder>/obj -j <JOBS>

The split options let each build compile in parallel. Verilator's default
compiler options are kept, and they contain no ``-march=native``. The objects
of Verilator's runtime library are compiled with the same command in every
build, so ``scripts/objcache.py``, which the builds call as their ``OBJCACHE``,
keeps the first build's copies in ``build/cov/runtime`` and hands them to the
later builds. The unit builds also share the precompiled runtime headers
(``verilated.h``, ``verilated_cov.h``, ``verilated_covergroup.h`` and
``verilated_timing.h``), which ``scripts/objcache.py`` compiles once in
``build/cov/pch`` for each set of compiler flags. Each model file then reads
its own model header as text after them, and the model's own precompiled
header is not made. The two precompiled headers of a model took about half
of a unit build (13.6 s of 25.6 s for ``fe_chain``). The top-level build keeps
its own precompiled header, because its model header is too large to read
in every file. Tests whose file lists expand to the same words, such as
``trk_fade``, which includes the list of ``trk_loops``, share one build.
Any other compile runs unchanged.
``dv/coverage.vlt`` turns coverage off in the transmitter, channel, firmware,
monitor and test files of the testbench, whose counters would slow every run
for points that are never read. The cover groups and cover properties of
``cdm_cover_pkg`` and ``cdm_tb_cover`` keep theirs.

Each test then runs as in ``make test``: ``gen.py``, the model with
``+outdir``, ``+seed`` and ``+verilator+seed`` (from the run's seed, or once
for each seed of a ``seeds.txt``), with ``+test=<name>`` for a top-level
test, and ``check.py``. A test passes when every step exits with 0 and the
model prints ``TEST PASSED``. Only passing tests contribute coverage. A
test listed in ``dv/known_failures.txt`` that fails is reported as known, as
in ``make test``, and is left out of the merge without failing the run. The
result of each test is kept in ``build/cov/<test>/result.txt``, and
``make coverage COVERAGE_NO_RUN=1`` runs nothing but merges and reports the
tests of the list that passed in earlier runs, so that a run split into
parts can be merged. Tests without a pass fail such a merge. The
coverage files of the passing tests are merged by ``verilator_coverage --write`` into
``build/cov/merged.dat``, and ``verilator_coverage --annotate`` writes the
annotated sources to ``build/cov/annotate`` with ``--annotate-min 1``, so that
one hit counts as covered there too. The figures and every cover bin with its
count are written to ``build/cov/coverage.txt``.

The first top-level test takes the shared build while the unit tests fill
the other workers. The top-level tests start as soon as that build is done,
and within each kind the longest tests start first, by the simulator's times
in ``dv/test_times.txt``. A worker passes over a unit test whose build
another worker is making and takes the next one, so that it does not wait.

Only files under ``rtl/`` are counted. The counts of every instance and every
test are added per source position before a point is judged, and a point with
a count of at least one is covered. Code in a generate branch that no test
elaborates has no points and is not seen.

1.1 Coverage Points
-------------------

Verilator 5.052 writes a type and a comment with each point, shown by
``verilator_coverage --annotate-points`` as ``type=`` and ``comment=``. The
script counts them as listed below.

.. table:: Point labels and how they are counted

   ==========  =====================  ==========================================================
   type        comment                Counted as
   ==========  =====================  ==========================================================
   line        block                  Line: a run of straight-line statements
   branch      if, else               Branch: the two arms of an ``if`` (the else arm exists
                                      even where the source has no ``else``)
   branch      cond_then, cond_else   Branch: the two results of a ``?:`` operator
   line        if, elsif, else        Branch: the arms of an ``if``/``else if`` chain below
                                      its first decision
   line        case                   Branch: one case item, the default included
   user        cover                  Cover point of a ``cover property``
   covergroup  (bin name)             Cover point, one per bin
   ==========  =====================  ==========================================================

Note that Verilator files else-if arms and case items under type ``line``, so
its own summary counts them as lines. The script counts every
point other than a block as a branch, so a missed saturation arm or case item
lowers the branch figure.

Line coverage is taken over source lines. Each point lists the source lines
it stands for (field ``S`` of the coverage file). A source line is measured
when at least one point stands for it and is covered when at least one of
those points is covered. Branch coverage is the fraction of branch points
covered.

1.2 Tests of the CI Run
-----------------------

``dv/coverage_tests.txt`` names the tests of ``make coverage``, one glob on
``<group>/<name>`` a line with its reason, and a leading ``!`` leaves the
matching tests out. A line that matches no test fails the run. The CI run
takes every unit test and one top-level test, as listed below.

.. table:: Tests of make coverage

   ====================  ==================================================================
   Tests                 Reason
   ====================  ==================================================================
   unit/\*               Each unit test drives its unit's own corners in a short run
   top/top_2k_qpsk_echo  Acquisition, lock and packets through the whole block and every
                         cover group, with an echo and random sink backpressure
   ====================  ==================================================================

The other top-level tests are left out because a top-level run in Verilator
takes about three times the simulator's CPU time (section 3.1), so that even
the shortest of them takes over six minutes of CPU. ``make coverage
TESTS=<part of a name>`` runs chosen tests instead, and ``make coverage
COVERAGE_LIST=`` runs every test.

1.3 Full Run
------------

``make coverage-full`` runs every unit and top-level test outside CI, with
``COVERAGE_TIMEOUT`` raised to 7200 s. It takes the tests in the order of
``dv/coverage_full.txt`` (``--in-order``): the CI tests first, then the
top-level tests that add the most cover bins, then every other one, so that
a run stopped early has done the tests wanted first. The top-level tests
take about 18,000 s of CPU in the simulator and about three times that in
Verilator, so a full run needs about 15 hours of CPU. A run stopped early
is merged by ``make coverage COVERAGE_LIST=dv/coverage_full.txt
COVERAGE_NO_RUN=1``, which reports the tests that did not pass and then
fails.

1.4 Pass Criteria
-----------------

``make coverage`` fails when any of the following holds:

* a test fails, times out or can't be built in Verilator
* a coverage file is missing, or holds a line that the script can't read
* a line of ``dv/coverage_tests.txt`` or of the waivers is malformed, has no
  reason or matches nothing
* a cover point of the verification plan (section 5 of
  ``doc/verification.rst``) has no group in the script, or its group is
  missing from the merged data
* the RTL total of lines or of branches is below 90% and the known issues do
  not list the missed target

A total below 90% is printed with its figures as ``MISSED``. While it lasts,
the targets table of the known issues (section 1.3) must hold a row that
starts with ``Line and branch coverage of 90%`` and gives the figures, and
the run then passes, in the same way as a test listed in
``dv/known_failures.txt`` runs without failing ``make test``. Without that
row the run fails. Once both totals reach 90% the script asks for the row
to be removed. A cover bin with a count of 0 is reported but does not fail
the run, because the plan sets no goal for the bins.

Each step of a test is stopped after ``COVERAGE_TIMEOUT`` seconds (2400 by
default) and then fails. Runs with ``TESTS`` report unused waivers and
missing cover groups as notes, because a part of the tests can't reach
them.

2. Waivers
==========

Waivers are kept in ``dv/coverage_waivers.txt``, one a line: a file or glob,
the lines, and the reason. The lines are given as ``N``, ``N-M``, a regular
expression ``/re/`` on the source text, a region ``/from/,/to/`` or ``*`` for
the whole file. A waiver removes every point that starts on a line it names.
The waivers in force are listed below.

.. table:: Waivers

   ==============================  ==================================  ===============================================
   File                            Lines                               Reason
   ==============================  ==================================  ===============================================
   every RTL file                  named ``property`` declarations     Verilator gives each declaration a line point
                                                                       that it never counts, because the property is
                                                                       evaluated at its assert statement
   rtl/common/cdm_ram_macro_sp.sv  shape functions                     Called only from localparam expressions and
                                                                       folded at elaboration, so never counted
   rtl/macros/\*.sv                whole files                         Simulation models of the PDK macros, which
                                                                       synthesis takes in their place
   ==============================  ==================================  ===============================================

No waiver covers design logic that runs in the block, such as saturation arms
or unreachable case defaults. Those stay in the figures below.

3. Results
==========

The figures below are those of the tests of section 1.2, 41 unit tests and
``top_2k_qpsk_echo``, on the tree of the branch after the merge of the
lock-hold tests (merge commit ``0c508d6``, whose RTL is that of the main
branch at ``efc6b67``). They were run with three workers as the first part
of ``make coverage-full JOBS=3`` and merged by ``make coverage
COVERAGE_NO_RUN=1``, which takes the list of section 1.2 and exited with 0.
Every test passed in Verilator, so every test is in the merge. Lines and
branches are counted as in section 1.1 after the waivers of section 2.

.. table:: Coverage per unit, CI list, measured by make coverage

   ======  ================  ======  ================  ======
   Unit    Lines             %       Branches          %
   ======  ================  ======  ================  ======
   acq     541 / 541         100.0   213 / 219         97.3
   chest   479 / 493         97.2    216 / 227         95.2
   common  174 / 175         99.4    66 / 70           94.3
   ctrl    609 / 610         99.8    245 / 246         99.6
   eqm     718 / 753         95.4    252 / 280         90.0
   fe      855 / 871         98.2    316 / 325         97.2
   fft     1596 / 1601       99.7    1233 / 1239       99.5
   outer   537 / 543         98.9    212 / 219         96.8
   sdm     368 / 368         100.0   174 / 177         98.3
   tps     184 / 184         100.0   87 / 88           98.9
   trk     959 / 961         99.8    390 / 410         95.1
   vit     223 / 223         100.0   95 / 95           100.0
   Total   7243 / 7323       98.9    3499 / 3595       97.3
   ======  ================  ======  ================  ======

On the merged tree that carries the estimate noise correction, the tracking
changes and the re-timing, ``make coverage JOBS=4`` gave 7409 / 7487 lines
(99.0%) and 3560 / 3653 branches (97.5%) after the waivers and hit 70 of the
385 cover bins, in 593 s of wall time on an otherwise idle machine.

Both totals meet the 90% goal. Before waivers the totals are 92.7% of lines
(7275 / 7851) and 96.8% of branches (3512 / 3627), and most of that
difference is the named property declarations. ``cdm_demod.sv`` and
``cdm_fe.sv`` only connect units and hold no point once those declarations
are waived. Continuous assignments and declarations carry no point in
Verilator, so they count neither way. The generated twiddle ROM
(``cdm_fft_twiddle_rom.sv``) holds about 1,030 of the lines and 1,026 of the
branch points, one per case item, and ``fft_symbols`` reaches all but its
default. The figures per file are written to ``build/cov/coverage.txt``.

3.1 Run Time
------------

The CPU time of each part of the CI list was taken from the step logs of
two runs on the shared 8-core machine at a load of about five runnable
processes per core: a run of the CI list stopped after 18 of its 42 tests had passed,
and the first part of the full run of section 3.2. Each step logs its CPU
time, which counts the compilers of a build. The parts are listed below.

.. table:: CPU time of make coverage on the CI list

   ======================================  ==========  ===============================================
   Part                                    CPU (s)     Source
   ======================================  ==========  ===============================================
   Top-level build                         233, 283    Both runs
   top_2k_qpsk_echo                        469         Run of the CI list
   Unit build, runtime objects compiled    23 to 55    15 builds, about 40 on average
   Unit build, runtime objects shared      5 to 42     14 builds of the full run, about 26 on average
   Unit runs, gen.py and check.py          850         Estimated from the 18 tests measured (640)
   Whole run, runtime objects shared       about 2500  Sum of the parts, 37 builds
   ======================================  ==========  ===============================================

Sharing the runtime objects saved 10 to 20 s of CPU in each build (fe_chanfilt
23 s to 5 s, sdm_stream 35 s to 20 s), about 500 s of a run. On two free
cores the run takes about 21 minutes,
and its longest path, the top-level build followed by ``top_2k_qpsk_echo``,
about 12 minutes. This is an estimate from the parts, not a run of
``make coverage`` on two free cores.

3.2 Full Run
------------

``make coverage-full JOBS=3`` was started on the same tree as section 3
(merge commit ``0c508d6``) and stopped after 42 minutes of wall time at a
load of about five runnable processes per core, because the time for it ran
out. The tests that had ended were merged by ``make coverage
COVERAGE_LIST=dv/coverage_full.txt COVERAGE_NO_RUN=1``, which failed as it
must, since most tests had not run. The full run therefore has not been
made. The results are listed below.

.. table:: Stopped full run, merged by make coverage COVERAGE_NO_RUN=1

   ==============================  ==============================================================
   Item                            Result
   ==============================  ==============================================================
   Tests merged                    43 of 130: the 42 of the CI list and top_2k_fifo_overflow
   Failed in Verilator             top_2k_stats: ``check.py`` found no run of consecutive windows
                                   of the re-encoded pairs that gives the STAT_BER_ERRORS
                                   readouts (block 8324, 8235, 8331, 11393, 12868, 12914 against
                                   8367, 8234, 8298, 11386, 12793, 12895), while the RS counts
                                   matched. The test passes in the simulator.
   Not run                         85 top-level runs, stopped or not started
   Known failure, not run          top_2k_budget_flat
   Lines                           7244 / 7323, 98.9%
   Branches                        3500 / 3595, 97.4%
   Cover bins hit                  67 of 370 (CI list 62): rate 7/8 and QPSK at 7/8,
                                   one more outer sync phase, FIFO full and drop
   ==============================  ==============================================================

A second run of ``make coverage-full JOBS=2`` was made on the tree of commit
``380f5bb``, at a lower priority than the other work on the machine, and
stopped after 2 hours 40 minutes of wall time. It ran the list in order, so
every unit test and the first nine top-level tests ended. The merge by
``make coverage COVERAGE_LIST=dv/coverage_full.txt COVERAGE_NO_RUN=1`` failed
as it must, and its figures are listed below.

.. table:: Second stopped full run, merged by make coverage COVERAGE_NO_RUN=1

   ==============================  ==============================================================
   Item                            Result
   ==============================  ==============================================================
   Tests merged                    50 of 138: every unit test and top_2k_qpsk_echo,
                                   top_2k_fifo_overflow, top_8k_guard_1_32, top_2k_tps_acq,
                                   top_2k_64qam_7_8, top_5mhz_carrier_mer, top_2k_reset_apb,
                                   top_2k_signal_loss and top_8k_ppm_p100
   Failed in Verilator             top_2k_stats, because of the pair file of the testbench (design review,
                                   U6), fixed after this tree
   Not run                         77 top-level runs
   Known failures, not merged      10
   Lines                           7412 / 7487, 99.0%
   Branches                        3563 / 3653, 97.5%
   Cover bins hit                  146 of 385
   ==============================  ==============================================================

Neither run covers every test, so the full figures required of
``make coverage-full`` have not been measured, and no cover bin is yet listed
with a reason for being missed. The full run needs about 15 hours of CPU on
an otherwise idle machine.

4. Uncovered Areas
==================

The table below lists what is still missed, unit by unit, the largest areas
first, as measured by the earlier run on the RTL before the move of the
types. The front end has gained points since (section 3). Line numbers refer
to the sources of that run, and the annotated
sources in ``build/cov/annotate`` show every point with its count. Areas
marked (R) are arms that end in ``return``, which Verilator can't count
(section 4.1), so they may have been reached.

.. table:: Uncovered areas

   =====  ======================================  ============================================================
   Unit   Where                                   What is missed
   =====  ======================================  ============================================================
   eqm    cdm_eqm_db.sv 105-110                   Readout limits at +DB_MAX and -DB_MAX
   eqm    cdm_eqm_mer.sv 83-121 (R)               Saturation of a sample, the readout limit, the dB limits and
                                                  the bias bins at both ends
   eqm    cdm_eqm_carrier.sv 267-270              Per-carrier word at +DB_MAX and -DB_MAX
   eqm    cdm_eqm_hold.sv 78-81                   Last cell of a symbol sent straight from the input
                                                  (``emit_input``)
   eqm    cdm_eqm_stamp.sv 53-56                  Reduction of a frame position by four frames
   eqm    cdm_eqm.sv 306-309 (R)                  Saturation of the equalized cell
   chest  cdm_chest_input.sv 510-514 (R)          Every item of the ``times`` weight case
   chest  cdm_chest_freq.sv 38-50 (R)             Saturation in ``round_to_sample`` and ``saturate_grid``
   fe     cdm_fe_gain.sv 100-103 (R), 260-263,    Output saturation, gain clamp at GAIN_MAX and GAIN_MIN,
          276                                     default of the step state machine
   fe     cdm_fe_halfband.sv 172-175              Output saturation of the filter
   fe     cdm_fe_nco.sv 90-100 (R),               Saturation stages of the NCO, the channel filter and the
          cdm_fe_chanfilt.sv 82-85 (R),           Farrow resampler
          cdm_fe_farrow.sv 113-116 (R), 380-381
   fe     cdm_fe_agc.sv 226-227, 293-294          Negative rounding clamp and gain accumulator clamp
   fft    cdm_fft_butterfly.sv 220-221 (R)        Butterfly saturation
   outer  cdm_outer_rs_chien.sv 209-210           More roots than root slots
   ctrl   cdm_ctrl_lock.sv 192                    Default of the lock state case
   =====  ======================================  ============================================================

4.1 Return Arms
---------------

Verilator 5.052 does not count an arm that leaves a function with
``return``. For example, ``next_base`` in ``cdm_outer_pfifo.sv`` was entered
6,832 times in the ``formal_pfifo`` test and its else arm was taken 6,420
times, yet its if arm, the wrap of the packet base, read 0. Such arms are
reported as missed, so the branch figures are lower bounds. Where the arm is
a plain ``if`` without an else, the count of the enclosing block minus that
of the else arm gives the real count. They are left in the figures rather
than waived, because a waiver would also hide the arms that no test
reaches.

5. Cover Points
===============

The cover groups of ``cdm_cover_pkg`` and the cover properties of
``cdm_tb_cover`` are collected in the top-level testbench, so in the CI run
only ``top_2k_qpsk_echo`` adds to them. Every cover point of the
verification plan has its groups in the merged data, and the bins hit in the
run of section 3 are listed below.

.. table:: Cover points of the verification plan, make coverage

   ===========================  ==========  ===================================================
   Cover point                  Bins hit    Missed in the CI run
   ===========================  ==========  ===================================================
   Mode and guard               3 of 14     8K and every guard but 1/4
   Constellation and rate       3 of 23     16-QAM, 64-QAM and every rate but 1/2
   Bandwidth                    3 of 19     5, 6 and 7 MHz and ±100 ppm
   APB access                   41 of 264   Most registers, table waits of 15 and more, bank
                                            timeout
   Lock state                   4 of 17     IDLE, AGC, FILL, SYNC as polled, every restart,
                                            relock, sync loss and retune
   FFT overrun                  1 of 3      Dropped symbol and the seq_break after it
   Erased symbol                1 of 2      Erased symbol
   RS decoding                  1 of 10     Every correction count above 0, uncorrectable
   Outer sync                   1 of 8      Seven of the eight group phases
   Packet FIFO                  1 of 4      Full, drop and flush in a packet
   AXI4-Stream                  3 of 3
   Per-carrier MER              0 of 3      Every bin (only top_5mhz_carrier_mer samples it)
   ===========================  ==========  ===================================================

In all 62 of the 370 bins are hit. The plan sets no goal for the bins, and
most of the missed ones are reached by top-level tests that the CI run
leaves out. ``make coverage-full`` collects them from every test, but that
run has not been completed (section 3.2), so no cover bin is yet listed with
a reason for being missed.
