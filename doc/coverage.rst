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
- a run that wrote no coverage data (a failed build, a timeout or an abort),
  unless it is a known failure, whose abort writes none and which is never
  counted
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
and wiring) and ``mtsu_ram_tile`` (one macro instance). The constant
functions of the RS-FEC units, which build the bit matrices and tables of
their local parameters, run only at elaboration and are excluded too. Those
of the frame check are not, which keeps its figure under 90 %.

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

The frame check points come from ``mtsu_tb_fcs_probe``, which ``tb_top``
binds to every instance of ``mtsu_frame_fcs`` by module name. It reads only
the unit's ports (a result that passes, a result that fails, and an end with
``beat_valid`` low), so no instance path inside the design is named. The
covergroup ``cg_fcs`` in ``mtsu_tb_cover.sv`` samples those counts, and a
frame with both ``fcs`` and ``trunc`` on the stream.

``run_tests.py --coverage --build-dir DIR`` and ``coverage.py --data DIR
--out DIR`` run the same flow in another folder, which leaves the folders of
``make coverage`` untouched.

The Verilator runs of ``make test`` carry the same coverage, with assertions
on, and their data is kept under ``build/tests/data``. ``make
coverage-report`` merges those runs instead of running the tests again,
which is how ``make ci`` reports coverage. The test runner records the run
list only when the whole list ran, so after a partial run the report fails.

2. Results
==========

The following table gives the figures of the coverage report over the
Verilator runs of ``make test`` in the eight-core CI run of d52373f, which
holds one restart per port (``make coverage-report``). All of its 182
Verilator runs (42 unit and 140 top-level) passed and count, and no test is
a known failure. That run reported 97.1 % of lines (5,892 of 6,068) and
97.1 % of branches (6,785 of 6,989), with the RS-FEC decoder's files at
89.7 % and 90.2 %, because the decoder's constant functions, which run only
at elaboration, counted as lines. The table gives the report run again over
that run's data once those functions were excluded (section 1), which
changes no hit.

==================== ======= ======= ======= ======= ======= =======
Unit                 Lines   Hit     %       Branch  Hit     %
==================== ======= ======= ======= ======= ======= =======
Lane front end         323     323   100.0     370     370   100.0
Marker lock            179     179   100.0     205     205   100.0
Deskew buffers         496     496   100.0     576     576   100.0
RS-FEC decoder         779     779   100.0     910     910   100.0
Decoder                253     253   100.0     301     301   100.0
Lane tracker           307     303    98.7     345     340    98.6
Stamp calculator       555     536    96.6     627     606    96.7
Time of day            519     515    99.2     584     579    99.1
Rate history           129     129   100.0     148     148   100.0
Frame output           534     511    95.7     640     614    95.9
Registers              610     601    98.5     677     665    98.2
Shared blocks           77      64    83.1      92      78    84.8
Top level               24      24   100.0      27      27   100.0
Other                 1188    1179    99.2    1382    1366    98.8
RTL total             5973    5892    98.6    6884    6785    98.6
==================== ======= ======= ======= ======= ======= =======

All 25 cover points of the test plan were hit, the control block point
(68 bins of type and place) with a least-hit bin of 19, and the target
passed.

The following table gives the figures of the same report in the eight-core
CI run of eda7830, which holds RS-FEC receive. All of its 171 Verilator runs
(42 unit and 129 top-level) passed and count.

==================== ======= ======= ======= ======= ======= =======
Unit                 Lines   Hit     %       Branch  Hit     %
==================== ======= ======= ======= ======= ======= =======
Lane front end         289     289   100.0     335     335   100.0
Marker lock            181     181   100.0     207     207   100.0
Deskew buffers         490     490   100.0     570     570   100.0
RS-FEC decoder         840     788    93.8     966     910    94.2
Decoder                249     249   100.0     295     295   100.0
Lane tracker           307     303    98.7     345     340    98.6
Stamp calculator       555     536    96.6     627     606    96.7
Time of day            519     515    99.2     584     579    99.1
Rate history           129     129   100.0     148     148   100.0
Frame output           534     511    95.7     640     614    95.9
Registers              600     591    98.5     662     650    98.2
Shared blocks           77      64    83.1      92      78    84.8
Top level               17      17   100.0      19      19   100.0
Other                 1188    1179    99.2    1382    1366    98.8
RTL total             5975    5842    97.8    6872    6717    97.7
==================== ======= ======= ======= ======= ======= =======

All 24 cover points were hit then. The figures of release 1.0 follow.


The following table gives the figures of the coverage report over the
Verilator runs of ``make test`` in a CI run from a clean clone with
``.ci/run`` on two cores (``make coverage-report``), on revision b2959b6.
All of its 126 Verilator runs (25 unit and 101 top-level) passed and
count, and no test is a known failure. The files of the reference capture unit and
the servo are reported under Other, because the unit table of
``dv/coverage.py`` does not name them.

==================== ======= ======= ======= ======= ======= =======
Unit                 Lines   Hit     %       Branch  Hit     %
==================== ======= ======= ======= ======= ======= =======
Lane front end         169     169   100.0     198     198   100.0
Marker lock            164     163    99.4     187     185    98.9
Deskew buffers         286     286   100.0     334     334   100.0
Decoder                213     213   100.0     254     254   100.0
Lane tracker           307     303    98.7     345     340    98.6
Stamp calculator       572     570    99.7     635     633    99.7
Time of day            519     515    99.2     584     579    99.1
Rate history           148     148   100.0     167     167   100.0
Frame output           544     521    95.8     652     626    96.0
Registers              560     551    98.4     615     603    98.0
Shared blocks           77      64    83.1      92      78    84.8
Top level                4       4   100.0       4       4   100.0
Other                 1188    1179    99.2    1382    1366    98.8
RTL total             4751    4686    98.6    5449    5367    98.5
==================== ======= ======= ======= ======= ======= =======

The RAM wrapper (``mtsu_ram_1r1w``, 53.6 % of lines) and the frame check
(``mtsu_frame_fcs``, 84.4 %) are the only files under 90 %. The RAM wrapper
has generate branches for flops and for macro tilings of several shapes, and
each RAM of a build takes one of them. The unhit lines of the frame check are
the constant functions that build its matrices at elaboration.

The following table gives the least-hit bin of each cover point of the test
plan over the passing top-level runs.

============================ ===== =========
Cover point                  Bins  Least hit
============================ ===== =========
Start on each PCS lane       20    23,116
Each terminate type          8     47,626
Last beat of 1 to 32 bytes   32    11,120
Start after terminate        1     237,582
Start in a marker gap        1     801
Cancelled frame              1     145
Dropped frame                1     22,331
Truncated frame              1     13,104
Parity error on a frame      1     4
Stamp in a new epoch         1     17
Stamp across a rollover      1     1
Degraded or invalid stamp    2     3,003
FCS check results            4     13,104
Port fault and realignment   1     28
Gray jump counted            1     7
Reference capture events     9     1
Servo events                 5     1
============================ ===== =========

All 17 points were hit and the target passed. On the latest revision the
report adds eight points, given with their least-hit bins in the CI run of
d52373f: one correction, seven corrections, an uncorrectable codeword, errors
in a marker codeword and both mode changes at 1 to 6, a restart after three
uncorrectable codewords at 1, and a control block at each place at 19.
