==========================
Melfi-TSU Sign-off
==========================

1. Layout Flow
==============

The block is laid out on ASAP7 by the stock OpenROAD flow, which takes the
synthesized netlist as it is and runs floorplan, placement, clock tree,
global and detailed routing, fill and the final report. The settings are in
``syn/layout/config.mk`` and the constraints are those of synthesis
(``syn/constraints.sdc``). ``make pnr`` synthesizes and times the default
build, synthesizes the reduced build (one port, deskew depth 16) and each
unit, lays out those netlists, prints the figures and runs the equivalence
check. ``make pnr-layout``, ``make pnr-report`` and ``make lec`` run these
steps alone, and ``make synth-reduced`` and ``make pnr-reduced`` do the same
for the reduced build only. The tools behind each target are listed in
the tool flow document (``tools/``).

The following table gives the settings that apply to every layout.

========================= ====================================================
Setting                   Value
========================= ====================================================
Platform                  ASAP7, RVT cells, NLDM libraries
Corners                   WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C),
                          WC as the default corner
Core clock ``clk``        1739 ps (575 MHz)
Lane clocks               2482 ps (402.83 MHz), one per lane clock bit
Port delays               -max half and -min a fifth of the period, on every
                          port but the clocks, resets and ``pps_in``
Macros                    ``fakeregfile_32x46`` and ``_64x64`` by the
                          platform's own LEF and Liberty files, unmodified,
                          one Liberty file at both corners (section 3.2)
Macro halo                2 um by 2 um
Core utilization          45 %
Placement density         0.60
Hold margin               5 ps
Cores                     4
========================= ====================================================

The reset synchronizer outputs reach tens of thousands of clear pins and are
not buffered by synthesis. Recovery and removal checks are therefore left out
until the reset nets are buffered after global placement, and only the data
pins are timed in the floorplan and global placement steps
(``syn/layout/data_pins_only.tcl``). From the placement repair on, every
check is timed.

The constraints reach the flow with their minimum and maximum port delays.
The summary (``make pnr-report``) reads the final constraints of each run
and fails where a port that is neither a clock nor a false-path input lacks
either delay.

2. Default Build
================

2.1 Build
---------

The default build (two ports, deskew depth 64) was laid out whole from the
netlist of ``make synth`` on the RTL before the
tracker and register-port timing fixes and the bounds on the Gray-coded
crossings. Detailed routing of this layout did not finish (section 2.2).
The following table gives what the layout took up to global routing, as
``make pnr-layout`` measured it.

=========================== ===============================================
Figure                      Value
=========================== ===============================================
Netlist cells               363,357 (``make synth``), 89,134 um2
Layout instances            429,207, of them 106 register-file macros
Cell area                   64,217 um2 (with tap, clock tree and repair cells)
Macro area                  29,775 um2
Core area                   199,289 um2 (die 201,210 um2)
Utilization                 47.2 %
Clock tree                  4,374 buffers
Hold buffers                2,253
Global route wirelength     3,167,668 um, overflow 118 tracks on 118 edges
=========================== ===============================================

2.2 Timing and Routing
----------------------

Timing at the end of global routing is taken on the parasitics of the global
routes and is the worst of the WC and BC corners. The following table gives
it after each step, as ``make pnr-layout`` measured it.

===================== ================= =================
Step                  Worst setup (ps)  Worst hold (ps)
===================== ================= =================
Placement repair      +42.0             +3.9
Clock tree            -82.2             +5.7
Global route repair   +64.6             +10.9
===================== ================= =================

Setup and hold were met at both corners after the repair of the global
route, with a total negative slack of 0. No figure after detailed routing and
extraction exists, so the sign-off figures of the default build (every net
routed, no router DRC violation, setup and hold slack per corner on the
extracted layout) are missing.

Detailed routing was stopped after 31 minutes, at its sixth iteration, with
7,764 violations (39,568 after the first iteration, 14,103 after the second
and 8,830 after the fifth). Of the 15,528 entries in the router's interim
report, 13,934 are spacing faults to fixed shapes on M4, and they lie along
the edges of the register-file macros (for example at x = 141.17 um to
141.23 um, the left edge of a ``fakeregfile_128x64`` placed at
x = 141.183 um). Of the 7,764 violations of its last report, 7,653 lie
within 0.12 um of the pin edge of a macro, 7,094 of them on M4. This is the
fault of the ``fakeregfile_128x64`` abstract that section 3.2 describes. The
RAM wrapper no longer uses that macro, and the default build has not been
laid out since, so its routing is still unproven.

2.3 Run Time
------------

The layout ran on four cores of a machine that other jobs loaded to about
20 runnable threads on 8 cores, so the times are long for the tool. The
following table gives the wall time of each stage, from the flow's logs of
``make pnr-layout``. The netlist took 9 minutes in ``make synth`` on three
threads.

======================== ==========================
Stage                    Wall time
======================== ==========================
Floorplan and repair     2 min 25 s
Macro placement          1 min 30 s
Taps and power grid      13 s
Global placement         6 min 53 s
Placement repair         1 min 50 s
Detailed placement       3 min 13 s
Clock tree and repair    21 min 56 s
Global route and repair  5 min 52 s
Detailed route           31 min, stopped
Total                    about 75 min, unfinished
======================== ==========================

2.4 Synthesis of the Fixed RTL
------------------------------

The tracker and register-port fixes and the bounds on the Gray-coded
crossings were synthesized (``make synth``) but not laid out. The following
table compares the two netlists, as ``make synth`` reported them.

=============================== ================ ================
Figure                          Laid out         Fixed RTL
=============================== ================ ================
Cells                           363,357          364,228
Area (um2)                      89,134           89,355
Setup, layout estimate (ps)     +64              +72
Setup, ideal clocks (ps)        -143             -84
Hold, fast corner (ps)          +3               +3
=============================== ================ ================

2.5 Reduced Build
-----------------

The reduced build (one port, deskew depth 16) holds every unit and the top
level, with one port instead of two, and its RAMs on 74
``fakeregfile_64x64`` and 4 ``fakeregfile_32x46`` macros. On the revision
with the rate history it was synthesized with ``make synth-reduced``
(241,694 cells, 58,019 um2, setup -3 ps with ideal clocks and +107 ps by the
layout estimate, hold +13 ps) and laid out by the layout step of
``make pnr`` on five cores, beside a two-core CI run.

The following table gives its figures, as the layout report of
``make pnr`` measured them. The slacks are the worst of each corner on the
extracted layout.

=============================== ===============================================
Figure                          Value
=============================== ===============================================
Layout cells                    272,275 and 78 register-file macros
Cell area                       43,159 um2 (macros 17,731 um2)
Die                             362.40 um by 362.40 um, utilization 46.9 %
Routed nets                     281,292 of 281,292
Router DRC violations           0
Ports with both delays          817 of 817 (11 clock or false-path inputs)
WC setup / hold (ps)            +237.2 / +30.5, total negative slack 0
BC setup / hold (ps)            +537.9 / +10.3, total negative slack 0
Wall time                       5.5 min
=============================== ===============================================

The reduced build meets every layout figure of sign-off on the platform's
own register-file views. The -3 ps of its synthesis under ideal clocks
is met by the layout, which repairs timing on the placed netlist, by 237 ps
at WC. The layout before the rate history, with the same settings, gave
+208.1 / +31.2 ps at WC and +517.9 / +8.1 ps at BC with 260,061 nets, and
the one before the frame check +231.2 / +26.8 ps and +556.2 / +10.6 ps with
243,540 nets. The default build has about 1.8 times its cells and 214
macros, and was not laid out, because the requirements let a block past
40,000 cells be laid out at reduced size and unit by unit.

On the RTL with one restart per port (d52373f), which holds the RS-FEC
hardware, ``make synth-reduced`` gave 367,514 cells, 78,149 um2, setup
+6 ps with ideal clocks and +104 ps by the layout estimate, and hold +11 ps,
and ``make pnr-reduced`` on four cores laid it out with the same settings.
The following table gives its layout report.

=============================== ===============================================
Figure                          Value
=============================== ===============================================
Layout cells                    408,489 and 95 register-file macros
Cell area                       61,432 um2 (macros 20,786 um2)
Die                             420.37 um by 420.37 um, utilization 47.0 %
Routed nets                     418,841 of 418,841
Router DRC violations           0
Ports with both delays          817 of 817 (11 clock or false-path inputs)
WC setup / hold (ps)            +184.5 / +33.6, total negative slack 0
BC setup / hold (ps)            +505.2 / +5.8, total negative slack 0
Wall time                       8.4 min
=============================== ===============================================

The equivalence check proved the routed netlist equal to its RTL in 211 s
(section 4). The units were laid out alone on the same RTL (section 3.1).

2.6 Synthesis of the Time-Path Fixes
------------------------------------

The deskew offset minimum of the stamp calculator, the marker table writes
of the register block and the PPS expectation add of reference capture were
restructured for 575 MHz (design document, sections 4.8.3, 4.11 and 4.12.4).
Synthesis now aims at every clock less a setup margin of 100 ps and reports
against the plain constraints, because a change of the text moves the slack
under ideal clocks by up to about 100 ps (tool flow document, section 3.1).
The following table gives ``make synth`` before the changes, with the RTL
changes alone (``SYNTH_MARGIN=0``), and on this revision with the margin,
which also held the time-of-day and servo changes of sections 7 and 8 of
the interface specification and the RAMs tiled from the 64x64 and 32x46
register files. Setup is at the slow corner under ideal clocks, and hold at
the fast corner.

=============================== ============ ============ ==============
Figure                          Before       RTL changes  This revision
=============================== ============ ============ ==============
Cells                           369,543      369,428      373,022
Register-file macros            106          106          214
Area (um2)                      89,936       89,940       109,832
Setup, ideal clocks (ps)        -70.5        -39.3        +9
Endpoints below zero            69           14           0
Setup, layout estimate (ps)     +7           -8           +103
Hold, fast corner (ps)          +3           not timed    +14
Crossings, setup and hold (ps)  +1552, +31   not timed    +1433, +31
=============================== ============ ============ ==============

Without the margin, the PPS output's step search (-39.3 ps), the partial
products of the stamp mapping multiply (-13.0 ps), a servo adder (-6.3 ps)
and one window check of the PPS validation (-5.9 ps) were below zero. The
step search and the servo adder were restructured afterwards (design
document, sections 4.10 and 4.13). The area grows with the 214 register
files, whose macro area is 48,488 um2. The crossing figures include the
lane FIFO storage paths, now bounded like the Gray pointers.

Two runs of ``make synth`` on the same revision gave the same netlist and
the same figures, so the figures of one run stand for the revision.

2.7 Synthesis with the Frame Check
----------------------------------

The frame check adds the CRC-32 pipeline, one 7-cycle record delay and a
32-entry stamp FIFO to each port. The following table gives ``make synth``
of the last three netlists on the way to this revision, with the 100 ps
synthesis margin. A run before the stamp FIFO grew to 32 entries gave
387,772 cells and +31 ps. Setup is at the slow corner under ideal clocks, and hold at the
fast corner.

=============================== ============ ============ ==============
Figure                          Run 1        Run 2        This revision
=============================== ============ ============ ==============
Cells                           402,955      403,848      404,241
Area (um2)                      114,308      114,465      114,572
Setup, ideal clocks (ps)        -31          -8           +9
Setup, layout estimate (ps)     +101         +90          +90
Hold, fast corner (ps)          +11          +11          +11
Crossings, setup and hold (ps)  +1432, +31   +1414, +31   +1432, +31
=============================== ============ ============ ==============

Neither failing path runs through the frame units. Run 1 missed on
the carry chain of an 11 by 6 partial product of the stamp mapping multiply,
which was then split into 11 by 3 products (design document, section 4.8.2).
Run 2 missed on the 24-bit segment of the mapped-time adder of the
offset stage behind its operand select, which now adds in two 16-bit
segments, as does the offset error adder beside it. The register-file macro
count (214) is unchanged.

2.8 Synthesis with the Rate History
-----------------------------------

The rate history adds the nominal time, a 27-cycle rate delay, the
reciprocal multiply and the change table once, and to each port a stamp
conversion with six 32-bit spans, a 29 by 32 bit multiply and 13 cycles in
place of 6. The following table gives ``make synth`` of the three netlists
on the way to this revision, with the 100 ps synthesis margin. Setup is at
the slow corner under ideal clocks, and hold at the fast corner.

=============================== ============ ============ ==============
Figure                          Run 1        Run 2        This revision
=============================== ============ ============ ==============
Cells                           426,819      427,412      427,273
Area (um2)                      119,066      119,205      119,193
Setup, ideal clocks (ps)        -48          -29          +12
Setup, layout estimate (ps)     +102         +92          +105
Hold, fast corner (ps)          +13          +13          +12
Crossings, setup and hold (ps)  +1432, +31   +1430, +31   +1432, +31
=============================== ============ ============ ==============

Run 1 missed on the 11 by 16 bit partial products of the reciprocal
multiply of the rate history, which now form two 11 by 8 bit halves and
join them a cycle later, and by 12 ps on the wrap adders of the stamp
conversion, whose age operand is now a full-width register instead of a
sign extension. Run 2 missed on the 24-bit segments of the final adds of
the mapping multiply, which this change did not touch, and of the new
span-times-rate multiply, and both now add in 16-bit segments. The
register-file macro count (214) is unchanged.

2.9 Synthesis with RS-FEC Receive
---------------------------------

RS-FEC receive adds to each port the RS-FEC decoder, the marker search and
chunk gearbox of each lane front end, the row reader of the deskew unit and
the reverse transcoder of the decoder. The following table gives ``make
synth`` of the two netlists of this change, with the 100 ps synthesis
margin. Layout, equivalence and the layout of the units were not run on
this RTL, so sections 2.5, 3 and 4 give the figures of release 1.0.

=============================== ============ ==============
Figure                          Run 1        This revision
=============================== ============ ==============
Cells                           673,753      677,885
Area (um2)                      158,702      159,194
Setup, ideal clocks (ps)        -144         +18
Setup, layout estimate (ps)     +134         +106
Hold, fast corner (ps)          +14          +11
Crossings, setup and hold (ps)  +1381, +31   +1380, +31
=============================== ============ ==============

Run 1 missed on 181 endpoints, all in the root list of the error search of
one port's decoder, where a thermometer chain over the 27 positions of a
search step fed the slot selection (35 logic levels, +40 ps in the unit
alone). The list is now formed in two stages, which pack groups of nine
positions first (design document, section 4.5). The worst path of this
revision is the PPS step add of the time-of-day counter, which the change
did not touch. The following table gives ``make synth-units`` of the units
that the change added or touched, on the RTL before the root list was
split. The decoder alone then had +153 ps with the split list.

==================== ======== ========== ============= =============
Unit                 Cells    Setup (ps) Layout        Hold (ps)
                                         estimate (ps)
==================== ======== ========== ============= =============
``mtsu_lane_rx``     20,092   +39        +148          +31
``mtsu_marker_lock`` 2,930    +25        +120          +22
``mtsu_deskew``      35,165   +96        +101          +28
``mtsu_fec_dec``     66,904   +40        +174          +11
``mtsu_pcs_decode``  8,443    +54        +113          +25
``mtsu_stamp``       32,730   +57        +124          +22
``mtsu_regs``        23,036   +141       +109          +31
``mtsu_rate_hist``   8,842    +123       +209          +31
==================== ======== ========== ============= =============

2.10 Synthesis with One Restart per Port
----------------------------------------

The change that gives every unit of a port the port's registered mode,
interval and restart, counts error blocks one per block, and forms the
decoder's constant field multiplies as bit matrices touched the lane front
end, marker lock, deskew, the decoder, the RS-FEC decoder, the stamp
calculator and the register block. The following table gives the two runs
of ``make synth`` on its RTL, with the 100 ps synthesis margin. Run 1 used
medium effort and missed under ideal clocks on nets of the register port's
decode (the AXI4-Lite read buffer's write enable from RREADY, and the
mailbox's sample write) with a fan-out of 30 to 116 and no buffer, and by
15 ps on the PPS step shift. None of that RTL had changed. Run 2 used high
effort, which ``make synth`` now takes, on the same RTL.

=============================== ============ ==============
Figure                          Run 1        Run 2
=============================== ============ ==============
Cells                           682,065      669,016
Area (um2)                      159,550      159,097
Setup, ideal clocks (ps)        -115         +10
Setup, layout estimate (ps)     +100         +101
Hold, fast corner (ps)          +11          +9
Crossings, setup and hold (ps)  +1352, +31   +1357, +31
CPU time (s)                    179          541
=============================== ============ ==============

The worst path of run 2 is the cycle count of a lane tracker. The following
table gives ``make synth-units`` of the units that the change touched.

==================== ======== ========== ============= =============
Unit                 Cells    Setup (ps) Layout        Hold (ps)
                                         estimate (ps)
==================== ======== ========== ============= =============
``mtsu_lane_rx``     20,473   +144       +117          +31
``mtsu_marker_lock`` 2,873    +3         +100          +22
``mtsu_deskew``      35,081   +60        +101          +28
``mtsu_fec_dec``     66,631   +35        +114          +11
``mtsu_pcs_decode``  8,572    +34        +128          +25
``mtsu_stamp``       32,695   +58        +108          +22
``mtsu_regs``        23,060   +61        +117          +31
==================== ======== ========== ============= =============

The reduced build was laid out and proved equal to its RTL on this RTL
(section 2.5), and ``make gls`` ran on the netlist of run 2 in both modes
(Melfi-TSU Gate-Level Simulation, section 4), and every unit was laid out
alone and proved equal to its RTL (sections 3.1 and 4).

3. Units
========

3.1 Results
-----------

Each unit of ``make synth-units``, and the marker round timer of the port,
is also laid out alone from the same settings and constraints, because the
equivalence check of the whole netlist does not finish (section 4). All
fourteen, the rate history unit included, were synthesized and laid out
again on the revision with the rate history, one after the other on five
cores by the layout step of ``make pnr``. Their ports carry the port delays
of the constraints, which do not hold inside the whole design, so their
timing is given for reference and is not the sign-off figure. The frame
check unit is laid out with its default tag of one bit. The following table
lists them, as the layout report of ``make pnr`` measured them. Cells
exclude tap and fill cells, a second figure counts the macros, and the
slacks are the worst of each corner on the extracted layout.

====================== =========== ====== ============= ===== ============= ============= =====
Unit                   Cells       Util.  Routed nets   DRC   WC setup/hold BC setup/hold Wall
                                   (%)                        (ps)          (ps)          (min)
====================== =========== ====== ============= ===== ============= ============= =====
``mtsu_lane_rx``       9,202       47.5   9196/9196     0     +550/+57      +722/+25      0.9
``mtsu_marker_lock``   3,436       52.8   4025/4025     0     +357/+45      +617/+17      0.8
``mtsu_marker_round``  57          52.8   61/61         0     +661/+82      +771/+38      0.8
``mtsu_deskew``        41,322 + 48 47.2   43996/43996   0     +427/+57      +637/+12      1.8
``mtsu_pcs_decode``    7,167       49.6   7509/7509     0     +384/+58      +649/+25      0.8
``mtsu_lane_tracker``  7,832       47.2   8809/8809     0     +344/+57      +639/+26      0.8
``mtsu_stamp``         34,924      47.8   37722/37722   0     +336/+38      +664/+14      1.1
``mtsu_tod``           16,577      47.7   17119/17119   0     +319/+50      +684/+22      1.0
``mtsu_frame_out``     52,597 + 56 46.8   55348/55348   0     +362/+55      +602/+6       1.7
``mtsu_frame_fcs``     6,750       47.4   6988/6988     0     +440/+63      +745/+30      0.8
``mtsu_regs``          27,766      51.4   30959/30959   0     +176/+63      +514/+28      1.2
``mtsu_ref_capture``   15,647 + 6  47.6   16664/16664   0     +254/+57      +632/+6       0.9
``mtsu_servo``         11,180      49.0   12160/12160   0     +236/+55      +635/+24      0.9
``mtsu_rate_hist``     10,713      49.0   11243/11243   0     +538/+50      +705/+21      0.9
====================== =========== ====== ============= ===== ============= ============= =====

Every unit routed with no DRC violation and met setup and hold at both
corners. The three units with register-file macros read the platform's own
abstracts.

On the RTL with one restart per port (d52373f), which holds the RS-FEC
hardware, every unit was synthesized again and laid out alone with the same
settings, one after the other on four cores. The RS-FEC decoder has 66,631
cells, past the 40,000 at which the requirements allow a block to be laid
out in parts, so its five parts are laid out in its place (the search holds
the field inverse, and the codeword buffer the block cut and its second
regrouping). The decoder's top level, a few hundred cells of wiring and
counters, is in the reduced build only. The following table lists them, as
the layout report measured them.

====================== =========== ====== ============= ===== ============= ============= =====
Unit                   Cells       Util.  Routed nets   DRC   WC setup/hold BC setup/hold Wall
                                   (%)                        (ps)          (ps)          (min)
====================== =========== ====== ============= ===== ============= ============= =====
``mtsu_lane_rx``       22,308      47.8   22381/22381   0     +443/+56      +678/+24      1.0
``mtsu_marker_lock``   3,757       52.4   4367/4367     0     +185/+44      +537/+17      0.8
``mtsu_deskew``        46,101 + 48 47.3   48752/48752   0     +242/+65      +526/+15      1.4
``mtsu_pcs_decode``    10,219      50.1   10976/10976   0     +234/+55      +584/+22      0.8
``mtsu_lane_tracker``  7,832       47.2   8809/8809     0     +344/+57      +639/+26      0.8
``mtsu_stamp``         36,609      47.8   39582/39582   0     +297/+37      +659/+14      1.2
``mtsu_tod``           16,577      47.7   17119/17119   0     +319/+50      +684/+22      0.9
``mtsu_frame_out``     52,597 + 56 46.8   55348/55348   0     +362/+55      +602/+6       1.6
``mtsu_frame_fcs``     6,750       47.4   6988/6988     0     +440/+63      +745/+30      0.8
``mtsu_regs``          29,806      51.1   33060/33060   0     +182/+79      +511/+35      1.1
``mtsu_ref_capture``   15,731 + 6  47.6   16737/16737   0     +269/+60      +633/+10      0.8
``mtsu_servo``         11,180      49.0   12160/12160   0     +236/+55      +635/+24      0.7
``mtsu_rate_hist``     10,713      49.0   11243/11243   0     +538/+50      +705/+21      0.6
``mtsu_marker_round``  57          52.8   61/61         0     +661/+82      +771/+38      0.5
``mtsu_fec_regroup``   2,187       55.0   2444/2444     0     +345/+88      +617/+41      0.6
``mtsu_fec_syndrome``  8,390       48.0   8648/8648     0     +238/+80      +573/+36      0.7
``mtsu_fec_keyeq``     14,932      47.8   15043/15043   0     +603/+88      +736/+38      0.8
``mtsu_fec_search``    16,430      47.3   16487/16487   0     +550/+47      +702/+18      0.9
``mtsu_fec_buffer``    30,016 + 17 47.3   31154/31154   0     +338/+65      +592/+7       0.9
====================== =========== ====== ============= ===== ============= ============= =====

All nineteen routed with no DRC violation and met setup and hold at both
corners, in 17.1 minutes of flow time together. The worst setup slack is
+182 ps at WC (the register block) and the worst hold slack +6 ps at BC
(the frame output). The equivalence check proved every routed netlist equal
to its RTL (section 4).

The register block alone has 4,783 ports, more than every second track of its
die edge can take, so its pins may use every track (``PLACE_PINS_ARGS``). That
setting applies to that unit only.

3.2 Register-File Abstracts
---------------------------

Every layout reads the platform's own LEF and Liberty files of
``fakeregfile_32x46`` and ``fakeregfile_64x64``, unmodified. The RAM
wrapper tiles deep arrays from these two and does not use
``fakeregfile_128x64`` (design document, section 4.14), because no layout
that held that macro routed clean on its platform abstract.

That abstract draws its 210 signal pins as 24 nm squares on M4 at the pin
edge, and its VDD and VSS rails on M4 from 48 nm inside that edge. The gap of
24 nm is less than the M4 corner spacing (40 nm), and a via on the pin takes
M4 to 28 nm from the edge, within 20 nm of a rail. Of the 210 pins, 105 lie
within 40 nm of a rail across the pin direction, so no route to them is free
of a fault, whatever the placement or supply grid. In ``fakeregfile_32x46``
and ``fakeregfile_64x64`` the rails start 96 nm from the pin edge.

The other likely causes were checked on the same layouts and ruled out. The
macro placement puts the centre of every pin on an M4 track. The supply grid
of the core has no M4 (rails on M1 and M2, straps on M5 and M6) and keeps a
2 um halo round each macro, so none of the faulting shapes belongs to it. The
pins are on M4 only, so routing layer limits cannot change their access.

The following table gives the layouts of earlier revisions whose RAMs were
built from ``fakeregfile_128x64`` on its platform abstract, as
``make pnr-layout`` and ``make pnr-report`` measured them. The halo is the
value of ``MACRO_PLACE_HALO``.

==================== ========= ====== ==============================
Unit                 Halo (um) DRC    Detailed route
==================== ========= ====== ==============================
``mtsu_ref_capture`` 2         583    ended, run of 12.1 min
``mtsu_ref_capture`` 6         287    7 rounds, no convergence
``mtsu_frame_out``   2         5,391  4 rounds, no convergence
``mtsu_deskew``      2         1,881  stopped at round 16
==================== ========= ====== ==============================

The wider halo halved the faults but left them at the pins next to a rail.

4. Equivalence Check
====================

``make lec`` proves each routed netlist against the source that it was
synthesized from. The reference keeps the register-file macros as library
cells, and the check uses the inner stages of synthesis as hints. Every clock
port is listed. The pulse and crossing rule is off because the design has
several clocks, so glitches and crossings are not checked. An x of the
reference (reads past the end of arrays whose size is not a power of two) may
take any value in the netlist. Only a proof counts as a pass, and an
undecided run is a failure. Each proof is a replacement claim with the
registers free (not paired one to one), checked by the tool's certificate
checker. The whole default build was tried only as its synthesized netlist
(on an earlier revision, 1,500 s budget on two threads), because it has no
layout. The following table gives the results on this revision, as
``make lec`` and ``make pnr-reduced`` measured them, apart from the first
row.

========================== ============ ========== ============================
Netlist                    Cells        Wall (s)   Result
========================== ============ ========== ============================
``mtsu_build``, synthesis  363,357      1,500      undecided (budget), earlier
                                                   revision
``mtsu_build``, reduced    408,489      211        equivalent, RTL with RS-FEC
                                                   receive (d52373f)
19 units of d52373f        57 to 52,597 0 to 19    equivalent, each (section 3.1)
``mtsu_build``, reduced    272,275      151        equivalent
``mtsu_lane_rx``           9,202        2          equivalent
``mtsu_marker_lock``       3,436        1          equivalent
``mtsu_marker_round``      57           1          equivalent
``mtsu_deskew``            41,322       15         equivalent
``mtsu_pcs_decode``        7,167        2          equivalent
``mtsu_lane_tracker``      7,832        3          equivalent
``mtsu_stamp``             34,924       18         equivalent
``mtsu_tod``               16,577       5          equivalent
``mtsu_frame_out``         52,597       23         equivalent
``mtsu_frame_fcs``         6,750        3          equivalent
``mtsu_regs``              27,766       11         equivalent
``mtsu_ref_capture``       15,647       7          equivalent
``mtsu_servo``             11,180       5          equivalent
``mtsu_rate_hist``         10,713       4          equivalent
========================== ============ ========== ============================

The reduced build (section 2.5) was checked by the equivalence step of
``make pnr``, against its source with the same top parameters. Every routed
netlist of the revision with the rate history is proven equal to its RTL.

5. Not Run and Misses
=====================

The following table lists each sign-off check that was not run or not met,
with its reason.

================================== ============================================
Check                              Status
================================== ============================================
Layout of the default build        Not run on this revision. The requirements
                                   let a block past 40,000 cells be laid out
                                   at reduced size and unit by unit, and the
                                   reduced build and the nineteen units
                                   stand in for it. Its one earlier layout, on RAMs
                                   of ``fakeregfile_128x64``, stopped in
                                   detailed routing with 7,764 violations
                                   (section 2.2).
Equivalence of the default build   Undecided on an earlier revision. The
                                   synthesized netlist against its source ran
                                   out of its 1,500 s budget (exit 2). It was
                                   not run again, and no routed netlist
                                   exists.
Equivalence of the top level       Proven for the reduced build only.
                                   ``mtsu_top`` and ``mtsu_port`` hold the
                                   wiring between the units and some logic
                                   of their own, which no unit contains, and
                                   only the routed netlist of the reduced
                                   build holds them (section 4).
Synthesis margin                   ``make synth`` meets with ideal clocks
                                   (+10 ps) because synthesis aims at each
                                   clock less 100 ps, and on the latest RTL
                                   only at high effort (sections 2.6 to
                                   2.10).
GDS merge and KLayout DRC          The merge was run by the flow for each
                                   layout. The KLayout rule deck was not run.
================================== ============================================
