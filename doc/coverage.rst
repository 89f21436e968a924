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
- a cover point of the verification plan with a covergroup bin that no
  passing top-level run hit, or with no bins in the data
- a cover property in the RTL that no passing run hit
- a run that wrote no coverage data (a failed build, a timeout or an abort)
- no passing unit run or no passing top-level run
- a file of ``rtl/mtsu.f`` with no coverage points, unless it is excluded
  whole
- a synthesis guard in a file with exclusions that is not listed exactly,
  which catches exclusions left behind when the file is edited

1.3 Exclusions
--------------

``dv/coverage_exclusions.txt`` lists excluded ranges as ``file:first-last``
with a reason. The ``ifndef SYNTHESIS`` blocks are excluded. They hold the
assertions with their checker state and, in ``mtsu_ram_1r1w``, the parity
injection hook ``flip_bit``. Nothing in them is built for synthesis. Three
files are excluded whole, because the simulator counts no line in them:
``mtsu_pkg`` (declarations and constant functions), ``mtsu_top`` (instances
and wiring) and ``mtsu_clk_gate`` (not instantiated in this release).

1.4 Cover points
----------------

The cover points of the verification plan are covergroups of the testbench
(Melfi-TSU Verification, section 5), which Verilator counts with
``--coverage-user`` and writes into the same data files as the lines and
branches. ``verilator_coverage`` merges their bins with the rest, and
``dv/coverage.py`` reads each plan point's covergroup path from the plan's
table and finds its bins by name in the passing merge. A point is hit when
it has bins in the data and every one of them counts at least once. The
counts printed by the scoreboard at the end of a test are not read.

``run_tests.py --coverage --build-dir DIR`` and ``coverage.py --data DIR
--out DIR`` run the same flow in another folder, which leaves the folders of
``make coverage`` untouched.

2. Results
==========

The following table gives the figures of ``make coverage`` from a clean
clone, as CI runs it. All 49 runs passed (12 unit runs and 37 top-level
runs), and every one left coverage data. The run took 15 min 32 s of wall
time for the whole of ``make ci`` on 8 jobs, of which the coverage builds
and runs took about 6 minutes.

==================== ======= ======= ======= ======= ======= =======
Unit                 Lines   Hit     %       Branch  Hit     %
==================== ======= ======= ======= ======= ======= =======
Lane front end         169     169   100.0     198     198   100.0
Marker lock            142     142   100.0     162     162   100.0
Deskew buffers         277     277   100.0     325     325   100.0
Decoder                213     213   100.0     254     254   100.0
Lane tracker           259     255    98.5     287     282    98.3
Stamp calculator       455     453    99.6     516     514    99.6
Time of day            450     444    98.7     498     491    98.6
Frame output           335     335   100.0     400     399    99.8
Registers              311     304    97.7     344     336    97.7
Shared blocks           55      55   100.0      68      68   100.0
Top level                9       9   100.0      10      10   100.0
RTL total             2675    2656    99.3    3062    3039    99.2
==================== ======= ======= ======= ======= ======= =======

The following table gives the files below 100 %.

========================= ======= ========
File                      Lines   Branches
========================= ======= ========
``mtsu_lane_tracker``     98.5 %  98.3 %
``mtsu_stamp_offsets``    98.8 %  98.9 %
``mtsu_tod``              99.6 %  99.7 %
``mtsu_tod_pps``          97.1 %  96.9 %
``mtsu_frame_writer``     100.0 % 99.6 %
``mtsu_regs_global``      96.1 %  96.0 %
========================= ======= ========

In that run the 14 cover points of the receive path were still counted from
the lines that the testbench printed, and all of them were hit. The target
passed.

The covergroups were then counted on their own, in a coverage run of the 42
top-level tests of the receive path. Verilator started each test from a
random state, with the design's assertions turned off until every clock had
one edge with its reset asserted. 41 runs passed, and ``deskew_limit`` at
depth 128 failed (Melfi-TSU Verification, section 7). The following table
gives the least-hit bin of each point over the passing runs.

============================ ===== =========
Cover point                  Bins  Least hit
============================ ===== =========
Start on each PCS lane       20    10,829
Each terminate type          8     25,436
Last beat of 1 to 32 bytes   32    6,290
Start after terminate        1     66,989
Start in a marker gap        1     288
Cancelled frame              1     40
Dropped frame                1     2,706
Truncated frame              1     1,708
Parity error on a frame      1     2
Stamp in a new epoch         1     13
Stamp across a rollover      1     1
Degraded or invalid stamp    2     0 (degraded)
Port fault and realignment   1     9
Gray jump counted            1     3
============================ ===== =========

No test delivers a stamp with status degraded, so that point is missed and
the target fails on it.
