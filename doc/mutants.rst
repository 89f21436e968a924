=====================================
Melfi-TSU Mutant Runs
=====================================

1. Method
=========

A mutant is a deliberate one-line fault in the RTL, applied to a copy of
``rtl/`` and run against the unit test of its unit. A mutant that the test
fails on is killed, and a mutant that passes shows a gap in the test unless
it is equivalent to the design. ``make mutants`` runs the whole table.

1.1 Draw
--------

``dv/mutants/draw.py`` reads every unit RTL file, that is every file in
``rtl/`` except the package, the wrappers (``mtsu_sync``, ``mtsu_rst_sync``,
``mtsu_cdc_fifo``, ``mtsu_fifo``, ``mtsu_ram_1r1w``) and the two assembly
levels ``mtsu_port`` and ``mtsu_top``. A candidate line is a complete
assignment, return or ``if`` condition on one line, outside the assertion
section under ```ifndef SYNTHESIS``. Declarations, comments,
instance connections, loop headers and lines that name the reset are not
candidates. The draw depends on the text it reads, so it can be repeated
only against the RTL as it stood when the table was drawn.

A line is control when it is a condition, when its result is a compare or a
Boolean of single bits, when it steps a counter by one, or when the name it
assigns marks a state, valid, ready, counter, pointer, lock or enable signal.
Every other line is datapath. Each class is shuffled with ``shuf`` from a
fixed random source, and 15 lines are taken from each, with at most
⌈15 / units⌉ per unit in a class so that the faults spread across the units.

The fault of a line is taken from the operators below. Every place on the
right-hand side or in the condition where an operator applies is listed in
the order of the table, and the line number modulo the count of places picks
one. A place inside a width cast or a replication count is skipped, because
a fault there mostly resizes a value.

The following table lists the operators.

=== ===================== =====================
#   Old                   New
=== ===================== =====================
1   ``==``                ``!=``
2   ``!=``                ``==``
3   ``&&``                ``||``
4   ``||``                ``&&``
5   ``<``                 ``<=``
6   ``<=``                ``<``
7   ``>``                 ``>=``
8   ``>=``                ``>``
9   ``+ 1``, ``- 1``      ``+ 2``, ``- 2``
10  ``!x``, ``~x``        ``x``
11  ``1'b1``              ``1'b0``
12  ``1'b0``              ``1'b1``
13  ``x[n]``              ``x[n+1]``
14  ``a | b``             ``a & b``
15  ``a & b``             ``a | b``
16  ``a ^ b``             ``a | b``
=== ===================== =====================

The table ``dv/mutants/mutants.tsv`` holds the id, file, line, class, old
text, new text and unit test of every mutant. The draw is made once. A row
leaves the table only when its mutant does not build or its line is gone,
and a later draw (``draw.py --add``) appends rows for lines not yet drawn.

1.2 Run
-------

``dv/mutants/run.py`` first runs every named unit test on the design, since
a kill means nothing where the test already fails. It then copies ``rtl/``
into ``build/mutants/<id>/rtl``, checks that the old text still stands at
its line (or, after later edits, exactly once in the file), applies the new
text and runs the unit test in the simulator with the plusargs and seed of
``dv/tests/unit.txt``. Mutants run in parallel, each with a wall-clock limit
of 300 s.

The following table gives the outcomes.

============ ============================================================ =========
Outcome      Condition                                                    Counts as
============ ============================================================ =========
killed       Exit code not zero, an error or failed assertion, a
             ``$fatal`` from the testbench watchdog, or no
             ``TEST PASSED``                                              kill
survived     The test passes                                              failure
waived       Survived, and listed in ``dv/mutants/waivers.tsv``           pass
no-build     The simulator reports a compile error                        neither
timeout      The wall-clock limit ran out                                 failure
line gone    The old text is no longer in the file                        neither
pending      The unit test is not yet in ``dv/tests/unit.txt``            neither
============ ============================================================ =========

The run prints one line per mutant and closes with
``N killed, N survived, N not built``. It exits with an error when a mutant
survives without a waiver, when a mutant times out, or when a unit test
fails on the design. At most two survivors can be waived, each with a
reason, and only when the mutant is shown equivalent.

2. Results
==========

The table holds 30 mutants, 15 control and 15 datapath, over all nine units.
Every mutant built, and every unit test passed on the design. The following
table gives the counts per unit.

============= ======= ======== ======== ====== ========
Unit test     Control Datapath Mutants  Killed Survived
============= ======= ======== ======== ====== ========
lane_rx       0       2        2        2      0
marker_lock   2       0        2        2      0
deskew        2       2        4        4      0
pcs_decode    2       1        3        3      0
lane_tracker  1       2        3        2      1
stamp         2       2        4        3      1
tod           2       2        4        3      1
frame_out     2       2        4        4      0
regs          2       2        4        4      0
Total         15      15       30       27     3
============= ======= ======== ======== ====== ========

The counts above are those of the first run.

The first failure of 20 kills was an error from a testbench check, of 4 a
concurrent assertion in the RTL, and of 3 a ``$fatal`` from a testbench
check. No kill came from a watchdog, and no mutant timed out.

2.1 Second draw
---------------

When the reference capture unit and the servo joined the design, a second
draw added eight rows for them (m31 to m38) with
``draw.py --add --count 4 --units mtsu_servo mtsu_ref_``, two control and two
datapath lines in each unit. Their unit tests are ``ref_capture`` and
``servo``. The following table gives the counts of their first run, with
``run.py --only m31 .. m38``.

============= ======= ======== ======== ====== ========
Unit test     Control Datapath Mutants  Killed Survived
============= ======= ======== ======== ====== ========
ref_capture   2       2        4        4      0
servo         2       2        4        4      0
============= ======= ======== ======== ====== ========

The first failure of six of these eight was an error from a testbench
check against the model or the specification, and of two (m31, m37) a
concurrent assertion in the RTL. Two rows left the table because their lines are gone. The tracker's
pipelining changed the line of m15 (``freq_cy_q <= 1'b0``), whose text now
stands at three places in the file, and the interrupt output of the register
block, the line of m25, now combines both status registers in another
statement. The table therefore holds 36 rows. When the servo's adder operands became
one-hot ORs, the lines of m35 and m36 were rewritten (``x_c = ~ACC_W'(gate_q)``
became ``x_c |= ~ACC_W'(gate_q)``, and ``y_b = ~ofs_ext`` became ``y_b |=
~ofs_ext``). Both rows follow their lines with the same inversion, because
the operand and its role are unchanged. The CI run of ``make mutants`` on
this tree killed all 36.

2.2 Frame check draw
--------------------

When the frame check joined the frame output, a third draw added four rows
for ``mtsu_frame_fcs`` (m39 to m42) with
``draw.py --add --count 2 --units mtsu_frame_fcs``. The draw names
``frame_out`` as their test, because the frame output's file list is the
first in ``dv/tests/unit.txt`` to read the unit. Each row was also run
against the unit's own test ``frame_fcs``, with a copy of the table that
names it. The following table gives the counts of their first run, with
``run.py --only m39 m40 m41 m42``.

============= ======= ======== ======== ====== ========
Unit test     Control Datapath Mutants  Killed Survived
============= ======= ======== ======== ====== ========
frame_out     2       2        4        3      1
frame_fcs     2       2        4        3      1
============= ======= ======== ======== ====== ========

Both tests killed m39, m41 and m42 with an error from a testbench check
against their own CRC-32. Both passed on m40, which changes the reset value
of a flag that is never read before it is loaded. m40 is equivalent to the
design, as section 3 shows, and is waived. The table now holds 40 rows. The
rows of the other units were not run again for this draw, except the four
``frame_out`` rows m11, m14, m19 and m23, which the frame check changes
reach and which were all killed.

2.3 Rate history rows
---------------------

When the stamp conversion moved onto the rate history, four rows were added
by hand rather than drawn, each aimed at a rule of the new logic. m43
(control) makes the stamp conversion select the newest held change instead
of the oldest one after the start, and m44 (datapath) drops one operand of
the span-times-rate reduction tree. Their test is ``stamp``. m45 (control)
moves the oldest entry of ``mtsu_rate_hist`` to the horizon with the valid
bit of the edge before, so an entry that leaves the window on the edge of a
new change would stay valid as the horizon, and m46 (datapath) gives a new
entry the ρ of the rate after its change instead of the rate before it.
Their test is ``rate_hist``. The following table gives the counts of their
first runs, with ``run.py --only``.

============= ======= ======== ======== ====== ========
Unit test     Control Datapath Mutants  Killed Survived
============= ======= ======== ======== ====== ========
stamp         1       1        2        2      0
rate_hist     1       1        2        2      0
============= ======= ======== ======== ====== ========

The first failure of m45 was the horizon order assertion of the unit, and
of m46 an error from a testbench check of ρ against exact integer
arithmetic. The table now holds 44 rows.

2.4 RS-FEC draw
---------------

When RS-FEC receive joined the design, a fifth draw added 16 rows (m47 to
m62), eight control and eight datapath, with
``draw.py --add --since 7dfc1a8 --count 8``, which limits the draw to the
lines added or changed since release 1.0. Row m44 left the table, because
the shared carry-save tree of the stamp path removed its line. The draw
names the first test in ``dv/tests/unit.txt`` that reads a file, which for
the front end, deskew and transcoder lines is the PCS-mode test of the unit.
Six rows (m52, m53, m55, m60, m61 and m62) therefore name the unit's RS-FEC
test instead (``lane_rx_fec``, ``deskew_fec`` and ``pcs_decode_fec``),
because the PCS-mode test never runs the mode of their lines. The following
table gives the counts of the rows' final runs, with ``run.py --only``.

============== ======= ======== ======== ====== ======== ======
Unit test      Control Datapath Mutants  Killed Survived Waived
============== ======= ======== ======== ====== ======== ======
regs           1       0        1        1      0        0
marker_lock    1       0        1        1      0        0
stamp          1       2        3        3      0        0
fec_dec        1       2        3        3      0        0
pcs_decode     1       0        1        1      0        0
pcs_decode_fec 0       1        1        1      0        0
lane_rx_fec    1       1        2        2      0        0
deskew_fec     1       2        3        3      0        0
rate_hist      1       0        1        0      0        1
Total          8       8        16       15     0        1
============== ======= ======== ======== ====== ======== ======

The first run, with the tests as drawn, left eight survivors. Six of them
were the rows above, which their RS-FEC tests then killed, except m52. Two
more got new checks: m49 (the stamp calculator's registered mode resets to
RS-FEC) is killed by a stamp unit case in which the core reset ends as a
marker round arrives, and m52 (the marker search's valid delay resets to
one) by the assertion ``a_offer_has_word``, because the extra word it offers
is dropped by the chunk gearbox, which is held clear until the lane's mode
is applied again after the lane reset. m54 is equivalent and waived
(section 3). The table now holds 59 rows.

2.5 Restart and field arithmetic draw
-------------------------------------

The change that gave every unit of a port one restart, counted error blocks
one per block and formed the constant field multiplies as bit matrices
removed the lines of six rows: m13 and m48 (marker lock's own interval
change detector), m49 (the stamp calculator's registered mode), m51 (the
descrambler's mode change detector), and m58 and m59 (the error search's
and the block cut's selection loops). Those rows left the table. A sixth
draw then added 10 rows (m63 to m72), five control and five datapath, with
``draw.py --add --since 6e0bfc8 --count 5``, which limits the draw to the
lines added or changed since the revision with RS-FEC receive. The three
front end rows (m63, m69 and m72) name ``lane_rx_fec``, because the restart
epoch and the marker search run only in its cases. The following table
gives the counts of the rows' runs in ``make mutants``.

============== ======= ======== ======== ====== ======== ======
Unit test      Control Datapath Mutants  Killed Survived Waived
============== ======= ======== ======== ====== ======== ======
lane_rx_fec    1       2        3        3      0        0
fec_dec        1       3        4        4      0        0
stamp          1       0        1        1      0        0
pcs_decode     1       0        1        1      0        0
marker_lock    1       0        1        1      0        0
Total          5       5        10       10     0        0
============== ======= ======== ======== ====== ======== ======

The first run left one survivor, m65, which resets the stamp calculator's
registered copy of the port's restart to one. The clear that it adds in the
first cycle after a reset meets offsets that the reset has already cleared.
The assertion ``a_restart_copy`` now checks the copy against the port's
restart in every cycle out of reset, the first included, because the port
holds its restart low in reset, and it kills the mutant. The table now holds
63 rows.

3. Survivors
============

The first run left three survivors, none of them equivalent to the design.
Each got a new check, and a second run of the whole table with
``make mutants`` killed all 30 mutants.

m54 of the RS-FEC draw is waived. Its line makes the carry-save tree add a
level while exactly two operands remain. That level takes no triple and
passes both operands on unchanged, so the tree's outputs are the same.
``eqy`` proves the mutant equal to ``mtsu_csa_tree`` at the parameters of
the rate history unit's reciprocal multiply (76 bits, 8 operands), the
instance that the row's test runs, with ``dv/mutants/m54.eqy`` in 77 s.

m40 of the frame check draw is waived. Its line resets ``adv2_short_q`` to
one instead of zero. The flag is read only with ``adv2_valid_q``, which is
reset in the same cycle and is set only in the cycle after ``adv1_valid_q``,
when the flag is loaded. ``eqy`` proves the mutant equal to the unit with
``dv/mutants/m40.eqy``, in which the flag and its valid bit stay in one
partition. The proof is run with
``eqy -f dv/mutants/m40.eqy -d build/mutants/m40/eqy`` after ``run.py`` has
built the mutant copy. The same script applied to the copy of m39, a fault
that the tests kill, fails as it should.

The following table gives the three survivors of the first run and the check
that now kills each.

==== ================================ =========================================== ============================================
Id   Line                             Why it survived                             Check added
==== ================================ =========================================== ============================================
m01  ``mtsu_stamp_offsets.sv:168``    Every lane after lane 0 counts as in        ``tb_stamp`` raises ``fault`` after marker
     ``collect_lane == '0`` becomes   sequence, so the rest of a marker round     word 2. ``offsets_valid`` must stay low,
     ``!=``                           after a clear commits an offset set.        and stamps invalid, until the next
                                                                                  complete round.
m03  ``mtsu_tod.sv:150``              A rate below nominal + limit whose high     ``tb_tod`` sets the rate to nominal + limit
     ``>`` becomes ``>=``             22 bits equal the limit's is clamped.       - 1 and nominal - limit + 1 and checks that
                                                                                  the applied rate equals the rate word.
m15  ``mtsu_lane_tracker.sv:386``     A restart reloads F about 1.3 ppm above     ``a_restart_nominal_freq`` in
     ``1'b0`` becomes ``1'b1``        nominal, which the loop then removes.       ``mtsu_lane_tracker`` checks the high
                                                                                  segment of F after a restart.
==== ================================ =========================================== ============================================
