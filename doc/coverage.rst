=====================================
Melfi-TSU Coverage
=====================================

1. Method
=========

Coverage is measured with Verilator on the same test lists as ``make test``
(``dv/tests/unit.txt`` and ``dv/tests/list.txt``). ``make coverage`` builds
every unit testbench and one ``tb_top`` per port count and deskew depth with
``--coverage-line`` and ``--coverage-user``, runs every test on its fixed
seed, and writes one data file per run under ``build/coverage/data``. The
files are merged with ``verilator_coverage`` into ``build/cov/passing.dat``,
its lcov form ``passing.info`` and annotated sources in ``build/cov/annotate``.
The target is included in the Makefile from ``dv/coverage.mk``.

Only passing runs count. A failing run that still wrote data is merged into
a second table, which is printed but never gates the target. The uncovered
lines and branch arms of the passing merge are listed by unit in
``build/cov/uncovered.md``.

1.1 Lines and branches
----------------------

A line is a source line of ``rtl/*.sv`` that holds a statement Verilator
instruments (an lcov ``DA`` record). A branch is one arm of an ``if``, an
``else``, a ``case`` item or a ``?:`` operator (Verilator's branch points,
lcov ``BRDA`` records), so an ``if`` without ``else`` counts two arms. Both
are counted once over all instances and parameter sets, and a line or arm is
covered when any passing run reaches it.

1.2 Pass rule
-------------

The target fails on any of the following:

- RTL line coverage under 90 % or branch coverage under 90 %, totalled over
  ``rtl/*.sv`` after exclusions
- a cover point of the verification plan not hit by a passing top-level run
- a run that wrote no coverage data (a failed build, a timeout or an abort)
- no passing unit run or no passing top-level run
- a file of ``rtl/mtsu.f`` with no coverage points
- a synthesis guard in a file with exclusions that is not listed exactly,
  which catches exclusions left behind when the file is edited

1.3 Exclusions
--------------

``dv/coverage_exclusions.txt`` lists excluded ranges as ``file:first-last``
with a reason. Only the ``ifndef SYNTHESIS`` blocks are excluded at present.
They hold the assertions with their checker state and, in
``mtsu_ram_1r1w``, the parity injection hook ``flip_bit``. Nothing in them is
built for synthesis.

1.4 Cover points
----------------

The cover points of the verification plan are counted from the logs of the
passing top-level runs. The scoreboard prints a line ``cover <point>:
<count>`` for every point at the end of each test. The points in the
following table are also counted from summary lines that the testbench
prints.

============================ ===============================================
Cover point                  Counted from
============================ ===============================================
Cancelled frame              ``cancelled`` in the port summary
Dropped frame                ``dropped`` in the port summary
Truncated frame              ``trunc`` in the port summary
Parity error on a frame      Frames with err in the parity tests
Degraded or invalid stamp    ``degraded`` and ``invalid`` stamp counts
Port fault and realignment   Port faults with ``aligned 1`` (deskew_limit)
Gray jump counted            Gray jumps after an injected fault
============================ ===============================================

2. Results
==========

The following table gives the figures of ``make coverage`` on the current
tree. All 12 unit runs passed. All 37 top-level runs stopped at 2 us on the
assertion ``a_waddr_range`` of the deskew bank RAM under Verilator and left
no data, so the top-level files (``mtsu_port``, ``mtsu_top``,
``mtsu_clk_gate``) have no figures and ``mtsu_frame_out`` has none outside
its assertions. The figures are therefore those of the unit testbenches
alone.

==================== ======= ======= ======= ======= ======= =======
Unit                 Lines   Hit     %       Branch  Hit     %
==================== ======= ======= ======= ======= ======= =======
Lane front end         169     169   100.0      58      58   100.0
Marker lock            142     142   100.0      42      42   100.0
Deskew buffers         277     277   100.0     235     235   100.0
Decoder                213     213   100.0      84      84   100.0
Lane tracker           259     255    98.5      53      52    98.1
Stamp calculator       455     453    99.6     146     146   100.0
Time of day            450     444    98.7      92      91    98.9
Frame output           335     335   100.0     127     125    98.4
Registers              311     304    97.7      71      68    95.8
Shared blocks           55      55   100.0      48      48   100.0
Top level              n/a     n/a     n/a     n/a     n/a     n/a
RTL total             2666    2647    99.3     956     949    99.3
==================== ======= ======= ======= ======= ======= =======

The following table gives the files below 100 %.

======================== ======= ===========================================
File                     Lines   Branches
======================== ======= ===========================================
``mtsu_lane_tracker``    98.5 %  98.1 % (unreachable ``default`` and a
                                 carry case of the phase step)
``mtsu_stamp_offsets``   98.8 %  100.0 %
``mtsu_tod``             99.6 %  100.0 %
``mtsu_tod_pps``         97.1 %  97.4 %
``mtsu_frame_writer``    100.0 % 97.5 %
``mtsu_regs_global``     96.1 %  91.7 %
======================== ======= ===========================================

The target failed. The line and branch totals pass, but no top-level run
passed, so none of the 14 cover points was hit, and 7 of them (start on each
PCS lane, each terminate type, last beat of 1 to 32 bytes, start after
terminate, start in a marker gap, stamp in a new epoch, stamp across a
rollover) are not yet printed by the testbench. The whole run took 11 min
15 s of wall time from clean on 8 jobs with the machine shared, most of it
in the five ``tb_top`` builds. The top-level tests themselves were not
timed, because each stopped within 0.3 s.
