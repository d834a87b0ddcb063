======================================
Chertsey-DEMOD Implementation on ASAP7
======================================

1. Flow
=======

The demodulator is synthesized whole for the ASAP7 slow corner (SS, RVT) at
one clock of 3038 ps (329.14 MHz) on ``i_clk``. Layout runs unit by unit
through the stock OpenROAD-flow-scripts flow, because the full design is far
above 40,000 cells. One layout configuration (``syn/config.mk``) and one SDC
(``syn/cdm.sdc``) serve every unit. Each routed netlist is then proved equal
to its RTL. The tools that run each step and their versions are listed in
``tools/README.rst``.

The steps are started from the repository root with the make targets below.
``FLOW_HOME`` must point to the flow's ``flow`` folder.

.. table:: Make targets

   ==========================================  ==================================================
   Command                                     Result
   ==========================================  ==================================================
   ``make synth``                              Netlist, log and summary in ``build/syn/cdm_demod``
   ``make synth SYN_TOP=cdm_vit``              The same for one unit
   ``make pnr UNIT=cdm_vit``                   Unit synthesis, layout in ``build/pnr/cdm_vit``,
                                               equivalence of the routed netlist in ``eq/``
   ``make pnr-report``                         Table of the layout figures of every unit from the
                                               reports of ``make pnr``
   ``make netlist-reset``                      Netlist of ``make synth`` from unknown state through
                                               reset, log in ``build/gate/reset``
   ``make netlist-top``                        ``top_2k_qpsk`` on the netlist of ``make synth``,
                                               log in ``build/gate/top_2k_qpsk``
   ==========================================  ==================================================

Synthesis and layout read ``rtl/cdm_demod.f`` and ``rtl/common/ram_macro.f``
with ``CDM_MACROS`` defined. The macro simulation models in ``rtl/macros`` are
never read by synthesis, which takes the macros from their Liberty files.

2. Constraints
==============

Every unit is timed against the same SDC. Port delays are given on all ports
but the clock, with separate minimum and maximum values.

.. table:: Timing constraints

   ==========================  ==================================================
   Item                        Value
   ==========================  ==================================================
   Clock ``i_clk``             3038 ps
   Input delay, maximum        607.6 ps (0.2 of the period)
   Input delay, minimum        50 ps
   Output delay, maximum       607.6 ps (0.2 of the period)
   Output delay, minimum       -20 ps
   Input driver                BUFx2_ASAP7_75t_R
   Output load                 2 fF
   Corners in layout           WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 0 C),
                               the temperature of the FF cell libraries. The RAM
                               macros keep their single typical timing (TT,
                               0.7 V, 25 C) at both corners.
   ==========================  ==================================================

The only exception is a false path from ``i_rst_n``. The reset net stays one
unbuffered net of several thousand loads until placement buffers it, so
synthesis and floorplanning time data paths only. From the resize step on,
the hook ``syn/time_reset.tcl`` takes the exception back, and the clock tree
step writes the SDC that routing and the final report read. The routed units
are therefore timed on every reset path.

The constraints set no clock uncertainty, latency or derate, so the slacks of
every layout carry no margin for jitter or on-chip variation. The fast-corner
hold slack of ``cdm_trk`` is +7.4 ps and that of ``cdm_sdm`` +19.1 ps (section
5.2). Because the units are laid out one by one, the paths between units are
timed only in ``make synth``, with ideal clocks.

3. RAM Macro Mapping
====================

3.1 Wrappers
------------

All RAMs sit behind ``cdm_ram_sp`` (one port) and ``cdm_ram_1r1w`` (one read
port and one write port). Without ``CDM_MACROS`` both are behavioral arrays
for simulation. With it, an array of more than 4,096 bits is tiled from the
PDK's macros by ``cdm_ram_macro_sp`` or ``cdm_ram_macro_1r1w``, and smaller
arrays stay as flip-flops. Ports, parameters and read latency of one clock are
the same in both forms, as is the behaviour at the ports: a write of the
single-port RAM leaves ``o_rdata`` unchanged, and a read of the two-port RAM
at the address written in the same clock returns the old word. ``o_rdata``
holds its value on every clock without a read.

Every enabled read and write must address a word below ``DEPTH``, and
assertions in both wrappers check this on every clock. Should an address pass
the end all the same, both forms behave alike: the write is dropped and the
read returns zero. The behavioral array is padded to 2^``ADDR_W`` words for
this, so that no index can pass its end. The padding is never written or
read.

The array is cut into depth banks of the macro's depth and width slices of its
width. The low address bits address the macro rows, and the high bits select
the bank. The bank select of a read is registered one-hot, and the read word
is an AND-OR of the bank outputs behind it, so the read latency stays one
clock. The macro output is used only in the clock after a read, because the
PDK does not state ``rd_out`` after a write or an idle clock. On every other
clock the output word is kept in a register of the wrapper.

The two-port wrapper writes the macro one clock late from a write register. A
read in the clock of a write then finds the old word in the macro, and a read
of the word still in the write register is served from that register. The
macro never gets a read and a write of the same row in one clock.

3.2 Shapes
----------

The single-port wrapper picks, from four fakeram shapes, the one whose tiles
take the least area with the 2 um placement halo on every side. The two-port
wrapper always uses ``fakeregfile_128x64``, which takes the least area of the
three register files for every array of the design. The shapes in use are
listed below with their count in the netlist of ``make synth``.

.. table:: Macros of the full design (make synth)

   =====================  ======  ==========  ======================================
   Macro                  Count   Area (um2)  Ports
   =====================  ======  ==========  ======================================
   fakeram7_2048x39       21      70,431      one port, clk, ce_in, we_in
   fakeram_256x64         9       6,192       one port, clk, ce_in, we_in
   fakeram_512x8          96      16,511      one port, clk, ce_in, we_in
   fakeram7_256x32        16      5,504       one port, clk, ce_in, we_in
   fakeregfile_128x64     259     71,274      rclk, ren_in, wclk, wen_in, wmask_in
   =====================  ======  ==========  ======================================

3.3 Simulation Models
---------------------

The models in ``rtl/macros`` are written from the pin lists and pin functions
of the LEF and Liberty files. Where these state nothing, the models take the
cautious reading below, so that a wrapper that relies on it fails its test.

.. table:: Model assumptions

   =========================================  ===================================
   Case not stated by the PDK                 Model
   =========================================  ===================================
   fakeram ``rd_out`` after a write clock     unknown
   fakeram ``rd_out`` after an idle clock     unknown
   fakeregfile ``rdata_out`` without a read   unknown
   fakeregfile read of the row being written  unknown
   fakeregfile ``wmask_in`` polarity          1 lets the data bit through
   Unknown control or address when enabled    whole array unknown
   =========================================  ===================================

The wrappers tie ``wmask_in`` high. If the mask were active low, the two-port
macros would never be written.

The polarity was looked for in the platform's Liberty file of the register
file (``fakeregfile_128x64.lib``, the only Liberty view of the macro, in the
NLDM library folder). ``wmask_in`` is declared there as a 64-bit input bus of
the data bus type with a capacitance of 0.005, a ``memory_write`` group that
names ``waddr_in`` as address and ``wclk`` as clock (the same group as
``wdata_in``), setup and hold checks against ``wclk`` and an internal power
group without a condition. No ``function`` attribute is given for any pin of
the cell, and the only ``when`` conditions in the file belong to the internal
power of ``wdata_in`` (``wen_in`` low and ``wen_in`` high). The ``memory``
group states only a RAM of 7 address and 64 word bits. The Liberty file
therefore does not state the polarity of the mask, and the LEF file gives
only the pin shapes. The platform's Verilog file of the same name describes
a single-port array with other pins (``addr_in``, ``we_in``, ``wd_in``,
``clk``, ``ce_in``) and no mask, so it is not a model of this macro and was
not used. The wrapper was left as it is, with a set mask bit taken as a
written bit. The reading stays an assumption that only the macro's provider
can settle.

3.4 Test
--------

``dv/unit/common_ram_macro`` checks both wrappers with ``CDM_MACROS`` against
an array model. It runs random traffic for 8,000 clocks on six sizes above
4,096 bits (1512x10, 6048x40, 2273x64, 612x8, 4097x1, 2600x33), checks the
output on every clock after a read, and demands at least 50 same-clock
read-write collisions and 50 reads of the word written one clock before. The
behavioral form is still covered by ``dv/unit/common_ram``.

4. Layout Settings
==================

``syn/config.mk`` sets the ASAP7 platform, ``CORNER = WC``, ``CORNERS = WC BC``
with the macro Liberty files added to both corners, the macro LEF files,
``GDS_ALLOW_EMPTY = fake.*``, a core utilization of 20 %, a placement density
of 0.55 and ``MACRO_PLACE_HALO = 2 2``. The macros are placed by
``syn/macro_place.tcl`` before the macro placer runs.

Every macro carries all its pins on one edge at a 0.144 um pitch, between the
ends of its M4 supply straps. With the macro placer's arrangement these edges
faced other macros across the halos, and routing ended with 970 spacing
faults at the pins. The script stacks the macros in columns from the left
core edge, turned (MY) so that the pins face right, with a channel of up to
16 um of standard cells before the next column. Each pin edge is also put
0.74 um before an M5 supply strap of the platform's grid, because a column
whose edge lay 0.3 um beside a strap still left 798 faults on ``cdm_vit``.
The channel is the widest, in steps of 0.2 um up to its limit, with which
every macro still finds room, and the script finds it by stacking the macros
on trial. Macros that find no room even without a channel are left to the
macro placer. At a core utilization of 25 % the channels of ``cdm_outer`` (51
macros) narrowed to 14.6 um and routing left 1,246 faults at the pins, so the
utilization is 20 %.

An earlier form of the script took the number of columns from the tallest
macro alone. In a unit with macros of two heights it counted far too many
columns, so ``cdm_eqm`` got no channel at all, and ``cdm_sdm`` and ``cdm_fft``
got narrower channels than their cores allow. The other units place their
macros exactly as before, which was checked by placing the macros of every
unit with both forms on the same floorplan. ``cdm_eqm`` reads its 54 register
files as one array, so the buses of every column cross the others. With
channels of 16 um its detailed routing still left 2,710 violations, nearly all
V4 cut spacing and M5 end-of-line faults on the pin edges of the register-file
columns, and the router stopped after four rounds. With channels of 32 um
3,006 violations were left after the fifth iteration, when the run was
stopped, and 2,979 of them lay on the pin edges of the second, fourth and
sixth register-file column. The strap pitch of 5.4 um is
112.5 M5 tracks, so the pin edges of alternate columns lay half a track apart,
and only the columns whose edge lay a whole number of 10.8 um from the first
strap were clean. Every register-file pin edge of ``cdm_vit``, ``cdm_trk``,
``cdm_outer`` and ``cdm_acq`` lies on that grid of 10.8 um, while four of the
twelve register files of the earlier ``cdm_sdm`` layout lay half a track off
and still routed clean, so the rule is not shown to hold for every unit.
``syn/config.mk`` therefore sets, for ``cdm_eqm`` alone, a channel
limit of 32 um (``MACRO_CHANNEL_MAX``) and a pitch of 10.8 um for the pin
edges (``MACRO_EDGE_PITCH``). The other units keep 16 um and 5.4 um.

``syn/corner_report.tcl`` writes the worst and total slack of setup and hold
at each corner of the routed unit to ``reports/.../6_corners.rpt``, and the
number of signal nets with two or more pins that carry no wire. ``make
pnr-report`` (``scripts/layout_report.py``) reads that report, the flow's
final and routing metrics, the synthesis summary, the equivalence result and
the commit that ``make pnr`` records, and prints one row per unit. It fails
on a missing report, a line it cannot parse, negative slack, a router DRC
violation, an unrouted net or an equivalence that was not proved.

5. Results
==========

5.1 Synthesis
-------------

The full design was synthesized by ``make synth`` on commit ef2751d. The slacks
below are taken with ideal clocks and wires estimated from fan-out, at the
slow corner, before any repair. Hold, the fast corner and routed wires are
not covered by this run.

.. table:: Full design after synthesis (make synth)

   =================================  ===============
   Figure                             Value
   =================================  ===============
   Cells                              409,811
   Registers                          85,796
   Area, cells and macros             229,689 um2
   Worst setup slack                  +129.1 ps
   Total negative slack               0 ps
   Endpoints within 200 ps            8
   Run time                           192 s wall
   =================================  ===============

Synthesis trades all spare time for area and keeps no margin of its own, so
it is set to build for 90 % of the period by its own estimate of the layout
(wires, clock tree and port buffers, ``tools/README.rst``). The clock period
of the constraints is not changed. The paths left within 200 ps of the clock
are listed below.

.. table:: Paths within 200 ps of the clock (make synth)

   ==============================================  ==========  =================
   Path                                            Endpoints   Slack (ps)
   ==============================================  ==========  =================
   Normalization shift to the remainder of the     3           +129.1 to +179.6
   centroid quotient (cdm_acq_read)
   Held pass factor to the lag products            3           +147.6 to +181.2
   (cdm_trk_dop)
   Gain bin to the error gain of a CSI class       2           +160.2 to +185.8
   (cdm_eqm_class)
   ==============================================  ==========  =================

The shift register of the quotient drives 128 loads before repair, which
sets the path. Its logic has not changed since the run on commit ca2945e,
which gave +118.9 ps on the same path, and an earlier run of the estimator's
common-phase turn gave +59.2 ps there, so the worst slack moves by tens of
ps between runs as the rest of the design changes. The Doppler readout and
the CSI classes did not change either, and their paths moved inside 200 ps
in this run. None of the logic added for the reading check, the extent
level, the smooth phase or the pilot-phase move has a path within 200 ps. The 200
ps kept for layout is therefore not met in synthesis on this path. The routed ``cdm_acq`` meets
the clock with +564.9 ps at WC (section 5.2). The class sum
arrays of ``cdm_eqm_class`` are read through views of 16 entries whose last
two read zero, because their 4-bit index could otherwise pass the end of
their 14 entries.

5.2 Layout of Units
-------------------

Each unit is laid out whole by ``make pnr UNIT=<unit>`` from the one
configuration and SDC of section 4, one unit at a time, and ``make
pnr-report`` reads the results. The units are listed below by their cell
count after synthesis. The units whose RTL changed last were laid out again:
``cdm_trk``, ``cdm_chest`` and ``cdm_acq`` on commit 8c754d5, whose RTL is
that of ef2751d and of this tree, ``cdm_ctrl`` on commit 1ad563c, and
``cdm_outer`` and ``cdm_fe`` on commit cd1d2b5. The sources of each of the
last three units and the types it uses are unchanged since. The other five
units were laid out on commit ca2945e, and their sources and the types they
use are unchanged since. Every unit listed was routed clean.

.. table:: Unit size after layout (make pnr, make pnr-report)

   =========  =======  ===============  ============  ===============  =========================================  ================  ===============
   Unit       Commit   Synthesis cells  Routed cells  Cell area (um2)  Macros                                     Macro area (um2)  Core area (um2)
   =========  =======  ===============  ============  ===============  =========================================  ================  ===============
   cdm_sdm    ca2945e  5,814            50,004        2,418            96 fakeram_512x8, 12 fakeregfile_128x64    20,225            104,889
   cdm_tps    ca2945e  7,093            8,865         1,424            none                                       0                 6,574
   cdm_outer  cd1d2b5  11,844           39,524        2,878            51 fakeregfile_128x64                      14,326            79,654
   cdm_vit    ca2945e  19,666           23,705        3,002            4 fakeregfile_128x64                       1,124             19,425
   cdm_fft    ca2945e  22,015           52,766        4,150            8 fakeram7_2048x39, 16 fakeram7_256x32     32,714            177,933
   cdm_ctrl   1ad563c  29,788           38,716        4,788            none                                       0                 20,803
   cdm_fe     cd1d2b5  37,889           44,028        5,847            none                                       0                 27,242
   cdm_acq    8c754d5  50,132           137,281       12,129           136 fakeregfile_128x64                     38,202            228,698
   cdm_chest  8c754d5  59,277           101,048       11,054           11 fakeram7_2048x39, 9 fakeram_256x64      43,577            263,862
   cdm_eqm    ca2945e  77,343           127,312       13,672           2 fakeram7_2048x39, 54 fakeregfile_128x64  21,942            164,528
   cdm_trk    8c754d5  82,887           100,377       13,554           4 fakeregfile_128x64                       1,124             66,989
   =========  =======  ===============  ============  ===============  =========================================  ================  ===============

The standard cells after routing include tap and tie cells and exclude fill
cells. The single-port macros are placed in ``cdm_sdm``, ``cdm_fft``,
``cdm_chest`` and ``cdm_eqm``, and the register file in ``cdm_sdm``,
``cdm_outer``, ``cdm_vit``, ``cdm_trk``, ``cdm_eqm`` and ``cdm_acq``.

The slacks, router DRC violations, unrouted nets and equivalence results of
the same runs are listed below. Slacks are the worst of each corner in ps,
and the run times are wall times on a machine shared with other jobs.

.. table:: Unit timing and checks after layout (make pnr, make pnr-report)

   =========  ========  =======  ========  =======  ===  ========  ===========  ==========  =========
   Unit       WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Equivalence  Layout (s)  Proof (s)
   =========  ========  =======  ========  =======  ===  ========  ===========  ==========  =========
   cdm_sdm    +1,209.0  +74.7    +1,799.1  +19.1    0    0         proved       130         12
   cdm_tps    +1,115.2  +52.5    +2,043.7  +26.9    0    0         proved       97          7
   cdm_outer  +770.7    +69.1    +1,313.9  +21.4    0    0         proved       58          4
   cdm_vit    +1,570.5  +72.9    +2,023.3  +20.7    0    0         proved       123         12
   cdm_fft    +497.4    +54.0    +1,536.1  +23.0    0    0         proved       224         29
   cdm_ctrl   +533.3    +40.1    +1,525.0  +15.9    0    0         proved       165         20
   cdm_fe     +585.9    +55.7    +1,542.4  +25.9    0    0         proved       74          16
   cdm_acq    +457.6    +34.2    +1,549.8  +14.5    0    0         proved       1,055       121
   cdm_chest  +936.8    +35.4    +1,743.2  +15.9    0    0         proved       855         127
   cdm_eqm    +509.6    +35.3    +1,588.4  +18.2    0    0         proved       419         67
   cdm_trk    +169.0    +39.9    +1,378.9  +8.6     0    0         proved       956         242
   =========  ========  =======  ========  =======  ===  ========  ===========  ==========  =========

Every unit therefore passes ``make pnr``: every net routed, no router DRC
violation, no negative setup or hold slack at either corner and the routed
netlist proved equal to its RTL. The runs shared the machine with a run of
the long tier of tests, so their times are wall times under load.

The unrouted count covers every signal net with two or more pins. The
equivalence proofs treat the registers as free (not paired one to one) and
compare the macros at their pins.

``cdm_eqm`` needed three runs on the RTL before the CSI classes. They are
listed below with the runs on commits 666be02 and ca2945e and the violation counts that
detailed routing reported after each iteration. The channel is the limit of
section 4, and the pitch is that of the pin edges.

.. table:: Detailed routing of cdm_eqm (make pnr)

   ===  ========  =======  =======  ==================================================  ========================
   Run  Commit    Channel  Pitch    Violations                                          End
   ===  ========  =======  =======  ==================================================  ========================
   1    d8c7505   16 um    5.4 um   16,096, 9,926, 7,956, 9,816, 9,800, 2,710           Router stopped, unrouted
   2    40f8de0   32 um    5.4 um   9,801, 5,103, 3,657, 4,336, 3,006                   Stopped by hand
   3    1c38d78   32 um    10.8 um  4,751, 1,184, 280, 68, 22, 0                        Clean
   4    666be02   32 um    10.8 um  9,192, 2,315, 705, 318, 155, 1, 2, 2, 0             Clean
   5    ca2945e   32 um    10.8 um  8,929, 2,182, 649, 244, 120, 0                      Clean
   ===  ========  =======  =======  ==================================================  ========================

Two earlier runs, on an older RTL (40,765 cells) and with the column estimate
that left no channel between the register files, ended detailed routing with
62 violations after 19 iterations, the first of them on V4 around x = 61 um,
and parasitic extraction then stopped. The equalizer RTL of runs 1 to 3 is
that of commit 30dee6f. Run 4 is the layout of the equalizer with the CSI
classes, on the same settings, and closed without a change to them.

The synthesis step of ``make pnr`` on commit ca2945e reported negative
slack in ``cdm_acq`` alone, with ideal clocks and its own wire estimate. The
path runs from the normalization shift of the centroid quotient in
``cdm_acq_read`` to its remainder and missed by 23.5 ps, the path that the
full design keeps at +118.9 ps (section 5.1). The routed unit meets the
clock with +564.9 ps at WC. The lowest routed setup slack of all units is
that of ``cdm_trk`` (+209.9 ps at WC, commit 7b37852) and the lowest hold
slack that of ``cdm_trk`` at BC (+8.8 ps).

5.3 Netlist from Unknown State
------------------------------

``make netlist-reset`` simulates the netlist of ``make synth`` with the
PDK's cell models and the macro models of ``rtl/macros``, with paths and
timing checks off. It synthesizes first when a source is newer than the
netlist. It runs two cases, ``make netlist-reset-target`` and ``make
netlist-reset-tuner``, each with a build of its own. The bench is that of the
unit tests ``reset_unknown`` and ``reset_unknown_tuner``, which run the same
cases on the RTL.

Every flip-flop and macro word starts unknown. ``i_rst_n`` is held low for 16
clocks and then released, and the inputs stay idle (no ADC strobe, PSEL low,
``i_ts_tready`` high). From the first reset edge on, the bench checks in every
clock that the control outputs (``o_lock``, ``o_irq``, ``o_ts_tvalid``,
``o_ts_tlast``, ``o_ts_tuser``, ``o_pready``, ``o_pslverr``, ``o_agc_update``
and the tuner word ``o_agc_gain``) carry no unknown bit, and that every output
holds its value of the reset table (interface specification, section 7.3).
After 5,000 idle clocks it reads every register of the map, the first and last
word of the four position lists, one word of three banks and one unmapped
address, and then waits another 5,000 idle clocks.

Last, it sets ``CTRL.acq_enable`` and feeds a 2K guard 1/4 QPSK signal of an
8 MHz channel at 30 dB C/N every 9 clocks for 100,000 clocks (11,112
samples). The reference model (``gen.py`` of the test) writes the IF as the
tuner delivers it at the word ``AGC_INIT``, in 1/16 of an ADC code. The bench
scales each sample by the present ``o_agc_gain`` (1/16 dB a step) and rounds
and clips it to 12 bits, so a tuner update changes the level that the ADC
sees. While the signal runs, the control outputs are checked in every clock,
and the registers are read round after round. Each read must complete
without wait states, with PSLVERR low and no unknown bit. One more round
follows the signal, and ``LOCK_STATE`` must then be known and past AGC, so
the tuner AGC must have locked and handed over to the correlator.

The two cases differ in the signal level and one register, as listed below.

.. table:: Cases of the netlist run

   ====================  =====================================  =====================================
   Item                  Target case                            Tuner case
   ====================  =====================================  =====================================
   Make target           ``make netlist-reset-target``          ``make netlist-reset-tuner``
   RTL test              ``reset_unknown``                      ``reset_unknown_tuner``
   Signal RMS            AGC target, 14 dB below full scale     6 dB below the AGC target
   ``AGC_CFG``           reset value (window of 1,024 samples)  ``agc_window_log2`` 8 (256 samples)
   Tuner word check      none                                   at least one update, final word within
                                                                ``agc_lock_band`` (16 steps) of 0x860,
                                                                ``FE_STATUS.agc_gain`` equal to
                                                                ``o_agc_gain``
   ====================  =====================================  =====================================

The tuner case writes the shorter window because at the reset window the AGC
hands over only after about 350,000 clocks on the RTL, several hours on the
netlist. With 256 samples it hands over within 80,000.

Both cases were run on the netlist of section 5.1. Their results are listed
below.

.. table:: Netlist from unknown state in both cases (make netlist-reset)

   ===========================================  ===============================  ===============================
   Check                                        Target case                      Tuner case
   ===========================================  ===============================  ===============================
   Control outputs and ``o_agc_gain``           Known in every clock             Known in every clock
                                                (110,908 clocks)                 (110,911 clocks)
   Outputs at their reset values, idle clocks   No difference                    No difference
   Register reads after reset                   At their reset values, no wait   As in the target case
                                                state, OKAY
   Lists, banks, unmapped address               No difference                    No difference
   Register rounds while active                 342 rounds, every read known     342 rounds, every read known
   Tuner word                                   0 updates, 0x800 throughout      36 updates, 0x800 to 0x859
   ``LOCK_STATE`` at the end                    0x2 (CP_SEARCH)                  0x2 (CP_SEARCH)
   Errors                                       0                                0
   Run time                                     330 s wall, build included       346 s wall, build included
   ===========================================  ===============================  ===============================

Both cases pass on the netlist of commit 7b37852.

Earlier runs of the bench had no tuner, read the registers only before the
signal and did not check ``o_agc_gain`` while it ran. Before the OFDM signal
the bench fed random 12-bit samples, which never take acquisition past AGC.
The results of that run on the netlist of an earlier revision, before the fix
of the tuner word's reset, are listed below.

.. table:: Netlist from unknown state, earlier run on random samples (make netlist-reset)

   ================================================  ================================================
   Check                                             Result
   ================================================  ================================================
   o_lock, o_irq, o_ts_tvalid, o_ts_tlast,           Known and at their reset values from the first
   o_ts_tuser, o_pready, o_pslverr, o_agc_update     reset edge through the idle clocks, known through
                                                     the random samples (110,315 clocks in all)
   o_ts_tdata, o_prdata                              0 from the first reset edge through the idle
                                                     clocks, outside the reads
   o_agc_gain                                        Unknown after the first reset edge, 0x800 from
                                                     the second
   Register reads (84)                               Reset value, no wait state, OKAY
   Position lists, bank words, unmapped address      0 and OKAY, answered and OKAY, PSLVERR with 0
   Random samples                                    10 tuner updates, LOCK_STATE 0x1 (AGC)
   Run time                                          275 s wall, netlist build included
   ================================================  ================================================

The tuner word reloads ``AGC_INIT`` in the first reset edge, while that
register takes its own reset value only in the same edge. The RTL shows the
same fault in the same clock, so it does not come from the netlist. An
earlier run, before the packet FIFO held its outputs at zero while empty,
also found ``o_ts_tlast``, ``o_ts_tuser`` and ``o_ts_tdata`` unknown in every
clock, driven from the unreset words of its output queue
(``u_outer.u_pfifo.u_queue.mem_r``). A run without reset
(``GATE_ARGS="+reset_clocks=0"``) leaves every control output unknown and
fails every check, as it must.

The tuner word has since been given its reset constant, and ``reset_unknown``
passes on the RTL. The run on the netlist of section 5.1, which has that
fix, passed every check of the table above with 0 errors in 110,315 clocks
(1,588 s wall on the loaded machine).

The run with the OFDM signal, on the netlist of ``make synth`` of the same
RTL, is listed below.

.. table:: Netlist from unknown state, earlier run with the OFDM signal (make netlist-reset)

   ================================================  ================================================
   Check                                             Result
   ================================================  ================================================
   Control outputs                                   Known in every clock from the first reset edge
                                                     (110,315 clocks)
   Outputs at their reset values, idle clocks        No difference
   Register reads (84), lists, banks, unmapped       No difference
   OFDM samples                                      11,112 samples, 0 tuner updates,
                                                     LOCK_STATE 0x2 (CP_SEARCH)
   Errors                                            0, TEST PASSED
   Run time                                          645 s wall, netlist build included
   ================================================  ================================================

That signal was on the AGC target, so the AGC locked without a tuner update.

5.4 Top-Level Test on the Netlist
---------------------------------

``make netlist-top`` runs ``top_2k_qpsk`` on the netlist of ``make synth``
with the PDK's cell models and the macro models, paths and timing checks off,
as in section 5.3. The bench is the top-level bench with the define
``CDM_NETLIST`` (``dv/top/cdm_top_netlist.f``). The define leaves out the
boundary, cover, measurement, lock and dump monitors, which read nets inside
the device, and adds a progress line every 100,000 clocks and the plusarg
``+max_cycles``. The test itself, its scoreboard, the port assertions and
``check.py`` are those of the RTL run. The lock invariant and the boundary
stream checks are therefore not applied to the netlist.

The one run made did not finish. It was stopped after 5,625 s of wall time,
at 500,000 clocks (56,296 ADC samples, about 5.5 symbols) by its last
progress line, with ``o_lock`` low and no packet out. That is about 90
simulated clocks per second on the shared machine, build included, and
between 92 and 147 clocks per second from one progress line to the next
between 200,000 and 500,000 clocks. On
the RTL the same test passes with lock at symbol 61 and ends after 74.3
symbols (about 6.85 million clocks and 495 s wall, in the test runner of
``make test`` with ``TESTS=top_2k_qpsk``, which runs the test from a random
start state), so the netlist run would need about 21 hours.

6. Numeric Budget
=================

The error power at each unit boundary was measured by ``make test
TESTS="top_2k_budget_echo top_2k_budget_flat top_2k_budget_held
top_8k_budget_held"`` on the RTL of this revision. Each test receives
noiseless 64-QAM 2/3 at guard 1/4 (2K unless named) and writes the
unit-boundary streams of the 24 symbols after lock. Its check.py rebuilds the transmitted cells with the reference model, fits one
complex gain and one delay per symbol and one static response per carrier,
which the equalizer removes with the channel, and gives the remaining error
in dB below a unit data cell. The ADC row runs a floating-point receiver on
the ADC words, and the front-end row compares the FFT window with that
receiver, so it holds the front end alone. The FFT row compares the carriers
with numpy's transform of the same window. Rows without a limit are
cumulative.

.. table:: Error at the unit boundaries (make test, top_2k_budget_* and top_8k_budget_held)

   ======================================  ========  ========  ==========  ==========  ========
   Boundary                                Echo      Flat      Echo, held  8K, held    Limit
   ======================================  ========  ========  ==========  ==========  ========
   ADC words, float receiver               −63.4 dB  −66.2 dB  −63.4 dB    −63.4 dB    −62 dB
   Front end against the float receiver    −66.5 dB  −62.6 dB  −66.5 dB    −66.7 dB    −59.9 dB
   FFT window samples                      −61.7 dB  −61.0 dB  −61.7 dB    −61.7 dB    ·
   FFT against numpy                       −68.5 dB  −71.6 dB  −68.5 dB    −67.7 dB    −60 dB
   Rotated carriers                        −60.8 dB  −60.6 dB  −60.8 dB    −60.7 dB    ·
   Channel estimate                        −57.7 dB  −61.7 dB  −57.7 dB    −53.3 dB    −49.6 dB
   Equalizer arithmetic                    −79.5 dB  −79.8 dB  −79.5 dB    −79.5 dB    −60 dB
   Equalized MER, CSI-weighted             61.2 dB   62.8 dB   61.2 dB     56.3 dB     ≥ 45 dB
   ======================================  ========  ========  ==========  ==========  ========

The echo is 0 dB at 0.9 Ng (461 samples in 2K, 1,843 in 8K). The held cases
use the same echo with ``AGC_CFG.agc_target`` at 0xE0 (14 dB below full
scale) and ``AGC_LOCK.agc_hold`` written 1 once the block has locked. In 2K
the held case reads the same as the echo case, because the tuner word no
longer moves after lock in either.
The limits are the lines of the noise budget in the architecture description (section 8), added
in power where two lines share a boundary. The front end and the NCO share
one row, and so do storage quantization and frequency interpolation in the
estimator.

At the reset register values (``AGC_CFG.agc_target`` 0xE0) the tuner AGC
integrates no single window inside its lock band once locked and corrects
only a mean error beyond half the band, so its word does not step inside FFT
windows while the level holds. The in-band gain applies a new gain only in
the guard after an FFT window. Every boundary is then within its budget
without a firmware hold. Before the AGC change the ADC words read −44.0 dB
(echo) and −49.9 dB (flat), because a 1/16 dB step of the tuner word inside
an FFT window spreads into every carrier and the ADC clipped at 12 dB below
full scale. Before the in-band gain waited for the guard, one of its steps
fell inside an 8K window and the front end read −56.3 dB in
top_8k_budget_held. Its steps between symbols still bias the channel
estimate of the symbols around them, which is why the 8K estimate reads
−53.3 dB against −57.7 dB in 2K.

7. Not Run
==========

The full design was not laid out whole, because it is far above 40,000 cells.
The units were laid out one by one instead, as in section 5.2. No KLayout
DRC or LVS was run on the GDS, and the fakeram macros have no layout in the
platform, so the GDS holds them as empty cells. The polarity of the register
file's write mask is not stated by the PDK (section 3.3), so the routed units
cannot confirm it either.

``make netlist-top`` did not finish (section 5.4), so no top-level test has
passed on the netlist.
