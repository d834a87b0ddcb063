==============================
Chertsey-DEMOD Code Coverage
==============================

1. Method
=========

Line and branch coverage of the RTL and the cover points of the verification
plan are measured in Verilator 5.052, because the simulator counts no line
or branch. ``make coverage`` runs ``scripts/coverage.py``. It builds every
unit test (a folder under ``dv/unit`` that holds a ``test.f``) in
``build/cov/<test>``, and the top-level testbench once, from
``dv/top/cdm_top.f``, in ``build/cov/top``, each with::

   verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
     --top-module tb --output-split 5000 --output-split-cfuncs 500 --output-groups 32 \
     -f <file list> -Mdir <build folder>/obj -j 4

The split options let each build compile in parallel. Verilator's default
compiler options are kept, and they contain no ``-march=native``.

Each test then runs as in ``make test``: ``gen.py``, the model with
``+outdir``, ``+seed`` and ``+verilator+seed`` (from the run's seed, or once
for each seed of a ``seeds.txt``), with ``+test=<name>`` for a top-level
test, and ``check.py``. A test passes when every step exits with 0 and the
model prints ``TEST PASSED``. Only passing tests contribute coverage. Their
coverage files are merged by ``verilator_coverage --write`` into
``build/cov/merged.dat``, and ``verilator_coverage --annotate`` writes the
annotated sources to ``build/cov/annotate`` with ``--annotate-min 1``, so that
one hit counts as covered there too. The figures and every cover bin with its
count are written to ``build/cov/coverage.txt``.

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

1.2 Pass Criteria
-----------------

``make coverage`` fails when any of the following holds:

* a test fails, times out or can't be built in Verilator
* a waiver has no reason, is malformed or matches no point
* the RTL total of lines or of branches is below 90%
* a covergroup or cover property of the verification plan (section 5 of
  ``doc/verification.rst``) is missing from the merged data of a full run

A cover bin with a count of 0 is reported but does not fail the run, because
the plan sets no goal for the cover points.

Each step of a test is stopped after ``COVERAGE_TIMEOUT`` seconds (900 by
default) and then fails.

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

The figures below were measured by ``make coverage COVERAGE_TIMEOUT=2400``
(see section 3.1) on the 36 tests then in the tree:
31 unit tests and 5 top-level tests. Every test passed in Verilator, so no
test was left out of the merge. Lines and branches are counted as in section
1 after the waivers of section 2.

.. table:: Coverage per unit, measured by make coverage

   ======  ================  ======  ================  ======  =============
   Unit    Lines             %       Branches          %       Measured by
   ======  ================  ======  ================  ======  =============
   acq     527 / 527         100.0   209 / 215         97.2    make coverage
   chest   424 / 435         97.5    195 / 204         95.6    make coverage
   common  180 / 180         100.0   66 / 66           100.0   make coverage
   ctrl    424 / 425         99.8    171 / 172         99.4    make coverage
   eqm     205 / 212         96.7    71 / 77           92.2    make coverage
   fe      681 / 712         95.6    250 / 269         92.9    make coverage
   fft     1465 / 1477       99.2    1177 / 1187       99.2    make coverage
   outer   526 / 532         98.9    204 / 210         97.1    make coverage
   sdm     368 / 368         100.0   174 / 177         98.3    make coverage
   trk     269 / 269         100.0   100 / 103         97.1    make coverage
   vit     218 / 218         100.0   93 / 93           100.0   make coverage
   Total   5287 / 5355       98.7    2710 / 2773       97.7    make coverage
   ======  ================  ======  ================  ======  =============

Both totals meet the 90% goal. The run still failed its time budget (section
3.1). ``cdm_demod.sv`` and ``cdm_fe.sv`` only connect units and hold no point
once the property declarations are waived. Continuous assignments and
declarations carry no point in Verilator, so they count neither way.

The generated twiddle ROM (``cdm_fft_twiddle_rom.sv``) holds 1,028 of the
measured lines and 1,026 of the branch points, one per case item. Without it
the totals are 98.5% of lines and 96.5% of branches. Before waivers the
totals are 92.0% of lines (5319 / 5780) and 97.1% of branches (2723 / 2805).
Most of that difference is the named property declarations.

The figures per file are written to ``build/cov/coverage.txt``.

3.1 Run Time
------------

CI aims at half an hour on 8 cores for all its targets together, with a hard
limit of two hours. ``make coverage`` stays outside ``make ci`` because it
does not fit that aim. The figures of section 3 come from the earlier tree of
five top-level tests. The run with every top-level test of the shared build
was started as ``make coverage JOBS=5 COVERAGE_TIMEOUT=3600`` on a shared
machine with a load average near 50, and was stopped after 58 minutes with
19 of its 60 tests done. The unit tests were then run on their own by
``scripts/coverage.py`` with two workers. The measured parts are listed
below.

.. table:: Run time of make coverage, shared machine, load average near 50

   ======================================  ==============================================
   Part                                    Wall time
   ======================================  ==============================================
   Top-level build in Verilator, -j 4      7.3 min, once for every top-level test
   2K top-level test                       8.1 to 22.7 min each, 1.8 to 4.2 times the
                                           simulator's time for the same test under the
                                           same load
   8K top-level tests and top_random       Not reached before the run was stopped
   ======================================  ==============================================

From the simulator's speed on an idle machine (0.5 s of wall time and 0.9 s
of CPU time per 2K symbol at 8 MHz) and the ratio above, the 29 runs of the
mode, reset, stream and checker tests need about 130 CPU minutes in Verilator
and the unit tests about 45, so those alone would take about 24 minutes of
``make coverage`` on 8 idle cores, and CI with them about 43 minutes. The TPS,
measurement, tracking and relock tests added since (29 more, several of 120
to 210 8K symbols) lengthen both runs further. These are estimates, not
measurements.

3.2 Tracking, TPS and Measurement Run
-------------------------------------

The tracking, TPS and measurement units joined after the run of section 3.
They were measured by one run of ``make coverage JOBS=2
COVERAGE_TIMEOUT=4800`` on the RTL of main at the ``LOCK_CFG.loop_wait``
reset change, with the unit tests ``trk_loops``, ``trk_loops_8k``,
``trk_rot``, ``trk_timing``, ``trk_window``, ``tps_frames``, ``eqm_mer`` and
``fft_ir`` and the top-level tests ``top_2k_tps``, ``top_2k_capture``,
``top_2k_lock_wait`` and ``top_5mhz_carrier_mer``. The run took 81.9 minutes
of wall time on the shared machine (load average 35 to 45), of which the
top-level build took 13 minutes and ``top_2k_tps`` alone 55 minutes.

``fft_ir`` and ``trk_timing`` passed in the simulator but failed their
``check.py`` under Verilator, because the numbers the bench prints from
packed struct fields differ from the simulator's (a carrier index of 98,304,
an extent centre 16,384 above the model's). Their coverage is left out of
the merge, so the figures below come from the other ten tests.

.. table:: Coverage per unit, tracking, TPS and measurement run (make coverage)

   ======  ================  ======  ================  ======  =============
   Unit    Lines             %       Branches          %       Measured by
   ======  ================  ======  ================  ======  =============
   acq     532 / 536         99.3    205 / 217         94.5    make coverage
   chest   469 / 493         95.1    207 / 227         91.2    make coverage
   common  141 / 141         100.0   56 / 59           94.9    make coverage
   ctrl    540 / 593         91.1    215 / 241         89.2    make coverage
   eqm     682 / 722         94.5    241 / 269         89.6    make coverage
   fe      800 / 838         95.5    283 / 307         92.2    make coverage
   fft     825 / 1608        51.3    452 / 1242        36.4    make coverage
   outer   503 / 541         93.0    187 / 215         87.0    make coverage
   sdm     332 / 368         90.2    157 / 177         88.7    make coverage
   tps     184 / 184         100.0   87 / 88           98.9    make coverage
   trk     731 / 733         99.7    289 / 311         92.9    make coverage
   vit     217 / 223         97.3    94 / 95           98.9    make coverage
   Total   5956 / 6980       85.3    2473 / 3448       71.7    make coverage
   ======  ================  ======  ================  ======  =============

The totals miss the 90% goal, and the run therefore failed, because this
set of tests was chosen for the three new units and not for the whole
block. Only ``trk_loops_8k`` runs an 8K FFT, so 769 of the 1,028 case items
of the generated twiddle ROM were not reached. Without the ROM the totals
are 95.7% of lines (5697 / 5952) and 91.5% of branches (2216 / 2422). The
new units are covered as follows: ``rtl/tps`` 100% of lines and 98.9% of
branches, ``rtl/trk`` 99.7% and 92.9%, ``rtl/eqm`` 94.5% and 89.6%. The
largest gaps of the new code are in ``cdm_eqm_hold.sv``, where a held cell
closing its symbol (lines 61-64) and a last cell sent straight from the input
(lines 74-81) were not reached, the limits at ``DB_MAX`` of
``cdm_eqm_db.sv`` (lines 105-110), and the reduction of a frame position by
four and three frames in ``cdm_eqm_stamp.sv`` (lines 53-56). The waivers of
the shape functions and of the macro models matched no point in this run,
because no test of the set builds with ``CDM_MACROS``.

4. Uncovered Areas
==================

The table below lists what is still missed, unit by unit, the largest areas
first. Line numbers refer to the sources as measured, and the annotated
sources in ``build/cov/annotate`` show every point with its count. Areas
marked (R) are arms that end in ``return``, which Verilator can't count
(section 4.1), so they may have been reached.

.. table:: Uncovered areas

   =====  ====================================  ============================================================
   Unit   Where                                 What is missed
   =====  ====================================  ============================================================
   fe     cdm_fe_gain.sv 92-95 (R), 224-227,    Output saturation, gain clamp at GAIN_MAX and GAIN_MIN,
          243                                   default of the step state machine
   fe     cdm_fe_nco.sv 80-83 (R), 89-92 (R),   Both saturation stages, default of the step state machine
          232
   fe     cdm_fe_agc.sv 209-210, 240-243        Negative rounding clamp, gain accumulator clamp at 0 and at
                                                full scale
   fe     cdm_fe_halfband.sv 148-151,           Output saturation of each filter
          cdm_fe_chanfilt.sv 67-70 (R),
          cdm_fe_farrow.sv 90-93 (R)
   chest  cdm_chest_input.sv 447-451 (R)        Every item of the ``times`` weight case
   chest  cdm_chest_freq.sv 38-41 (R),          Saturation in ``round_to_sample`` and ``saturate_grid``
          47-50 (R)
   eqm    cdm_eqm_hold.sv 74-81, 108-111        Last cell of a symbol sent straight from the input
                                                (``emit_input``)
   eqm    cdm_eqm.sv 246-249 (R)                Saturation of the equalized cell
   fft    cdm_fft_readout.sv 151, 177,          Rescale by a right shift with rounding (a positive scale),
          260 (R), 268-271 (R)                  output saturation, default of the read state machine
   fft    cdm_fft_butterfly.sv 187-190 (R)      Butterfly saturation
   fft    cdm_fft_engine.sv 118,                Defaults of the engine case, the octant case and the ROM
          cdm_fft_twiddle.sv 51,
          cdm_fft_twiddle_rom.sv 1040
   acq    cdm_acq_hyp.sv 356-357 (R),           Clamps of the metric and of the magnitude input, never
          cdm_acq_int.sv 320-321 (R)            reached by the counts of section 4.1
   acq    cdm_acq_corr.sv 51-52 (R)             Input clamps, reached by the counts of section 4.1
   trk    cdm_trk_rot.sv 73 (R), 339-340 (R)    The 8K ramp, which ``trk_loops_8k`` takes in a return arm,
                                                and output saturation, never reached by the counts of
                                                section 4.1
   outer  cdm_outer_rs_chien.sv 209-210, 254    More roots than root slots, default of the search state
   outer  cdm_outer.sv 233-234                  Drop counter (no test drops a packet through ``cdm_outer``)
   outer  cdm_outer_rs_kes.sv 137,              Default of the key-equation case, the ``i_first`` arm of the
          cdm_outer_rs_syn.sv 118,              group-start select, wrap of the packet base
          cdm_outer_pfifo.sv 29-30 (R)
   sdm    cdm_sdm_depuncture.sv 193,            The else of ``step_advance``, ``b_index`` at all ones, the
          cdm_sdm_symbol.sv 110,                else of ``cfg_perm``
          cdm_sdm_tables.sv 100
   ctrl   cdm_ctrl_lock.sv 164                  Default of the lock state case
   =====  ====================================  ============================================================

4.1 Return Arms
---------------

Verilator 5.052 does not count an arm that leaves a function with
``return``. For example, ``next_base`` in ``cdm_outer_pfifo.sv`` was entered
6,832 times in the ``formal_pfifo`` test and its else arm was taken 6,420
times, yet its if arm, the wrap of the packet base, reads 0. Such arms are
reported as missed, so the branch figures are lower bounds. Of the 63 branch
points missed, 36 are arms that end in ``return``. Where the arm is a plain
``if`` without an else, the count of the enclosing block minus that of the
else arm gives the real count. By that rule the clamps of
``cdm_acq_corr.sv`` were taken 27 and 10 times, while those of
``cdm_acq_hyp.sv``, ``cdm_acq_int.sv`` and ``cdm_trk_rot.sv`` were not
taken. They are left in the figures rather than waived, because a
waiver would also hide the arms that no test reaches.

5. Cover Points
===============

No testbench under ``dv/`` and no RTL file contains a covergroup or a
``cover property``, so none of the cover points in section 5 of the
Chertsey-DEMOD Verification Plan is collected yet, and ``make coverage``
reports no user point. The script lists every covergroup bin and
``cover property`` that a test adds (types ``covergroup`` and ``user`` of the
coverage file) with its count in ``build/cov/coverage.txt``. The cover points
of the plan stand as follows.

.. table:: Cover points of the verification plan

   ===========================  =========  ============================================
   Cover point                  Collected  Collected by
   ===========================  =========  ============================================
   Mode and guard               no         none
   Constellation and rate       no         none
   Bandwidth                    no         none
   APB access                   no         none
   Lock state                   no         none
   FFT overrun                  no         none
   Erased symbol                no         none
   RS decoding                  no         none
   Outer sync                   no         none
   Packet FIFO                  no         none
   AXI4-Stream                  no         none
   Per-carrier MER              no         none (no covergroup samples it yet)
   ===========================  =========  ============================================
