=====================================
Melfi-TSU Verification
=====================================

1. Testbench
============

The top-level testbench ``tb_top`` drives ``mtsu_top`` from its ports only.
A C reference model, called over DPI, generates the transmit side of every
port and computes every expected value. The testbench makes the clocks from
the model's numbers, delivers the model's lane words, and compares what
leaves the block against the model.

The following table lists the testbench parts.

======================== ========================== ===============================================
Part                     File                       Job
======================== ========================== ===============================================
Reference model          ``mtsu_model.c``           Transmit side, frame records, wire times,
                                                    time-of-day arithmetic, servo reference
Model self-check         ``mtsu_model_check.c``     Independent receiver run on the model's
                                                    lane words without the design
PMA driver               ``mtsu_tb_pma.sv``         Four lane clocks and lane words per port
Stream sink              ``mtsu_tb_axis_sink.sv``   TREADY patterns, beat capture, hold checks
Register master          ``mtsu_tb_axil.sv``        AXI4-Lite reads and writes
Scoreboard               ``mtsu_tb_pkg.sv``         Frames, TKEEP, TLAST, TUSER, stamps, order
Tests                    ``mtsu_tb_tests.svh``      Test bodies, selected by ``+TEST``
Design hooks             ``tb_hooks.svh``           Paths of the RAM wrappers for parity injection
======================== ========================== ===============================================

1.1 Clocks
----------

The core clock runs at 575 MHz with edge n placed at n x 1000/575 ns, so the
time of every core edge is known exactly. Each lane clock runs at
402.83203125 MHz x (1 + ppm) with its own phase. Edges are placed at absolute
times (phase + c x period), so rounding to the 1 fs time precision never
accumulates. Word c of a lane is driven at the falling edge before rising
edge c, and ``lane_valid`` is low while the model marks the lane as down. A
stopped lane clock holds low while its words are still drawn, so the lane
resumes at the phase that its transmitter kept.

1.2 Sampling
------------

The stream sink and the register master sample handshakes at the falling
edge of the core clock, where every signal is settled, and drive at the
rising edge. A handshake seen at the falling edge after edge n completes at
edge n + 1, and its cycle follows edge n. The snapshot convention of the
interface specification (section 7.3) then gives ToD(n) for the cycle in
which ARVALID and ARREADY are both high.

1.3 Parameters and plusargs
---------------------------

``tb_top`` takes the parameters ``NPORTS`` and ``DESKEW``, which set the port
count and deskew depth of ``mtsu_pkg::cfg_t``. The frame buffer and the
descriptor queue keep their defaults. The following table lists the
plusargs.

============== ========= =========================================================
Plusarg        Default   Meaning
============== ========= =========================================================
TEST           smoke     Test to run
SEED           random    Model seed (transmit data, skew, lane assignment, phases)
INTERVAL       1024      Marker interval in blocks per PCS lane
PPM            100       Lane clock offset, +PPM on even ports and -PPM on odd ports
SKEW           64        Largest random skew between PCS lanes in blocks, at most
                         the deskew depth
ASSIGN         1         Random PCS-to-physical lane assignment (0 keeps lane k on
                         physical lane k/5, slot k mod 5)
DELAYS         0         Unequal physical lane delays of 0 to 16 ns
STAMPS         10000     Stamps measured by the accuracy tests
EXTRA          0         Skew beyond the deskew depth in the deskew limit test
SMALL          0         Minimum-size frames in the buffer-full test
WATCHDOG       600000    Core cycles after which a test fails as hung
============== ========= =========================================================

2. Reference model
==================

2.1 Transmit side
-----------------

The model builds the aggregate 64b/66b stream of each port from frames of
random and directed sizes and gaps. A frame is a start block (0x78 with six
preamble bytes and the SFD), data blocks, and a terminate block of the type
that fits the last 0 to 7 bytes. Gaps are idle blocks (0x1E). A gap of zero
places a start block directly after a terminate block. Random frames carry
a correct FCS.

Payloads are scrambled with x^58 + x^39 + 1 in wire order. Blocks are
distributed round-robin over 20 PCS lanes, so round r holds aggregate blocks
20r to 20r + 19 with block k on PCS lane k. Every round whose number is a
multiple of the marker interval is a marker round, in which every lane
carries its alignment marker (M0 M1 M2 BIP3 M4 M5 M6 BIP7, control header).
Markers are not scrambled and do not advance the scrambler. BIP3 is the
bit-interleaved parity of the lane since the previous marker, and BIP7 its
complement.

Each PCS lane is delayed by its skew in PCS-lane bits and placed in one slot
of one physical lane, and the five slots of a physical lane are interleaved
bit by bit. Serial bit n of physical lane l carries bit n div 5 - skew of the
PCS lane in slot n mod 5. Bit j of word c of that lane crosses the PMA at
phase(l) + (64c + j) x period / 64.

2.2 Injected faults
-------------------

The following table lists the faults that the model injects.

========================== ===================================================
Fault                      Model action
========================== ===================================================
Error block                0x1E block with eight /E/ characters
Start then error           Error block directly after a start block
Start then terminate       Terminate block without data after a start block
Error inside a frame       Error block after the first 16 bytes
Marker bit error           One bit of one lane's next marker inverted on the
                           wire, after BIP
Bit errors                 Random bits inverted on one physical lane
Lane loss                  ``lane_valid`` low and random words for a number of
                           blocks
Lane loss after a start    Lane loss from the round after a start block on
                           the start block's physical lane
Skew change                Skew of one PCS lane moved during traffic
========================== ===================================================

Frames near a fault are marked loose. A loose frame may be lost, cut with
``err`` or stamped invalid, but a stamp marked valid must still meet the
valid-stamp bound. The window runs from the deskew span before the fault to
three marker intervals after it.

A lane slip between two markers is invisible to the PCS, so the frames it
corrupts may leave without ``err``. A test that slips a lane gives the
scoreboard a delivery window for frames whose bytes match no frame sent. The
window opens at the slip and closes one deskew depth plus 3 us after the
slipped lane's first marker position that follows it, that is its own
marker position at the skew before the slip. Outside such a window a frame
that matches nothing sent is an error, with or without ``err``.

2.3 Wire time and stamp
-----------------------

The model records each frame's bytes from the destination address to the
FCS, the round r and PCS lane k of its start block, and its wire time
W(r) + k x 640 ps, where W(r) is the earliest time at which the first
sync-header bit of any block of round r crosses the PMA.

The time of day and the time base start from zero and begin to advance
within 32 core cycles of the core reset release, so the model takes no start
cycle from the design. The time of day is anchored by a snapshot read. Between core edges the scale
is linear, so the time of day at instant t in the anchor's epoch is the
anchored value plus (t - t_anchor) x rate / core period. Each commanded step
adds its signed amount to the offset of the following epoch, and a change of
latency or asymmetry adds a zero step. The expected stamp of a frame in epoch
e is its wire time on the scale of epoch e, less the latency and asymmetry
registers in force for e. Every later snapshot is checked against the same
arithmetic.

For the PPS output the model gives the interval from the time of day at a
core edge to the next instant that lies a given offset past a whole multiple
of the reference period. An edge is the last one before that instant when
the interval is above zero and at most one applied rate. The rising edge uses
an offset of zero and its code is that interval divided by the delay step.
The falling edge uses the PPS width as the offset.

2.4 Servo reference
-------------------

``mtsu_servo_init`` and ``mtsu_servo_sample`` hold a double-precision servo
(step after N consecutive offsets above the threshold, then PI under the
rate limit) that takes one offset per update and returns the step and the
rate adjustment. The servo is not built in this release, and no test uses
this reference yet.

2.5 Model self-check
--------------------

``mtsu_model_check.c`` runs the model without the design. It rebuilds the
slots of each physical lane from the serial bits, finds block lock from the
sync headers, identifies lanes from the marker table, checks marker spacing
and BIP, aligns the lanes at their markers, descrambles, decodes the frames,
and compares bytes, cancel and error flags, start lane and wire time with
the model's records. The wire time is computed from the bit positions that
the receiver found. It also checks the time-of-day arithmetic across a
rollover and a step, and the PPS code.

3. Checks
=========

The following checks run in every test.

========================== ==============================================================
Check                      Rule
========================== ==============================================================
Frame bytes                Every delivered byte equals the model's, in frame order
TKEEP and TLAST            All ones except the last beat, which keeps length mod 32 bytes.
                           TLAST on the last beat only
TUSER                      Stamp fields zero after the first beat, err and trunc zero
                           before the last, reserved bits zero
Hold                       TVALID and every payload field stable while TREADY is low
One stamp per frame        Each frame matches the next model frame, and its stamp is its
                           own (within 5 ns after settling, frames are 6.4 ns apart at
                           least)
Valid stamp bound          A stamp marked valid is within 800 ps of the model's stamp
Order                      Stamps within one epoch never decrease
Time of day                Snapshots every 4 us within 10 ps of the model. Within an
                           epoch the time of day moves at the rate within 100 ppm and
                           keeps its offset to the time base
Nothing lost               At the end every model frame is delivered, cancelled, or loose
Counters                   FRAME_CNT equals delivered frames, DROP_CNT the dropped ones,
                           TRUNC_CNT the truncated ones, RESYNC_CNT is zero
Gray jumps                 GRAY_JUMP_l is zero on every lane without an injected fault
Reset                      TVALID, AWREADY, WREADY and ARREADY low while ``rst_n`` is low
                           and until the second rising edge after its release
Time base start            At the first snapshot after a core reset the time base started
                           0 to 32 core cycles after the release, and the time of day
                           equals the time base
Unmatched frames           A frame that matches no frame sent is delivered only inside a
                           test's slip window, or with err where no window is set
Watchdog                   A test still running after the cycle limit fails
========================== ==============================================================

4. Tests
========

The tests are listed in ``dv/tests/list.txt`` as
``name ports deskew_depth seed plusargs``. Each prints its figures, ends with
``TEST PASSED``, or stops with ``$fatal``. The following table lists them.

======================= ================================================================ ==================================
Test                    Stimulus and checks                                              Figure or target
======================= ================================================================ ==================================
smoke                   One port, 300 frames of 64 to 256 bytes                          Frames end to end
end_to_end              1, 2 and 4 ports, skew up to 64 blocks, lane clocks at 100 ppm,  Every byte checked
                        random TREADY, random sizes to 1518 bytes and directed sizes
                        around 8- and 32-byte boundaries, back to back
stamp_accuracy          Two ports at +100 and -100 ppm, skew up to 64 blocks, 10,000     99.9 % within 400 ps, no valid
                        stamps after 65,536 settling cycles                              stamp beyond 800 ps
throughput              Back-to-back 64-byte frames on every port, TREADY low one cycle  Mpps per port, no drop
                        in four
lane_fault_recovery     Physical lane 1 of port 0 down for 1,000 blocks, also at         Valid stamps within two marker
                        +100 ppm                                                         intervals of the lane's return
deskew_limit            Skew of exactly the deskew depth (no port fault), then a         Port faults counted, realignment
                        retrain of physical lane 1 at depth plus 5 blocks (fault) and
                        a second retrain back at the depth, at depths 16, 64 and 128
block_slip              PCS lane 5 slips by 5 whole blocks while aligned, within the     Unmatched frames only up to the
                        deskew depth, so block lock holds. A port fault must be counted  slipped lane's marker position,
                        at the lane's next marker position, and after realignment every  then a fault and recovery
                        frame must be whole with a stamp that is not invalid
frames_65               65-byte frames at line rate, TREADY low one cycle in four        Drops counted, each delivered
                                                                                         frame keeps its stamp
start_then_error        Start then error block, start then empty terminate, error        CANCEL_CNT, pairing
                        inside a frame, mixed with traffic
fault_after_start       Lane loss from the round after a start block, three times        Pairing after realignment
buffer_full             TREADY held low for 20 us with long frames, or with 64-byte      DROP_CNT equals missing frames
                        frames (descriptor queue)
max_len                 MAX_LEN of 200 bytes, frames up to 400 bytes                     trunc and err, TRUNC_CNT
parity_deskew           Parity errors in a deskew bank                                   PERR_CNT, err on touched frames
parity_frame            Parity errors in the frame buffer while TREADY is low            PERR_CNT, err on touched frames
lane_assign             Random lane assignments with physical lane delays of 0 to        Accuracy over 3,000 stamps
                        16 ns, two seeds
lane_reset_earliest     Lane reset of the physical lane holding the earliest PCS lane    No valid stamp beyond 800 ps
marker_parity           Parity errors in the deskew bank holding a marker round          No valid stamp beyond 800 ps
time_step               Four steps (+12,345 ns, -7 s 500 ns, +1 s 999,999,999 ns,        Stamps correct in their epoch
                        -1 ns) under traffic
seconds_rollover        Step to 4 us before a second boundary under traffic              Stamps across the rollover
start_after_marker      Starts in the deepest-skewed lane in the round after a marker    Stamps and frames
relock_ppm              Lane reset and relock at +100 ppm                                Recovery of valid stamps
latency_change          LATENCY and ASYM written under back-to-back traffic              Cycles to the epoch change, order
reset_core              Core reset in mid-traffic, a write and then a read presented in  First access in the cycle that
                        reset. Each must be accepted in the cycle that opens at the      opens 1.5 cycles after a release
                        second rising edge after a release at a falling edge, the write  at a falling edge, reset value,
                        must take effect and the read must return the reset value        realignment
reset_lane              Lane reset in mid-traffic, a read in the release cycle           Register port unaffected
marker_bit_error        One bit error in one marker while aligned                        One mismatch, no fault, no loss
lane_clock_stop         One lane clock stopped for 100 us                                Recovery, no wrong valid stamp
pps_default_period      Step to 3 us before a tick with the 1 s period                   Rise, code and fall on the edges
                                                                                         the model gives
======================= ================================================================ ==================================

5. Cover points
===============

The following cover points are counted by the scoreboard and the tests.
At the end of every test the scoreboard prints one line
``cover <point>: <count>`` for each point that it counts, summed over the
ports. A point made of bins (PCS lanes, terminate types, last-beat sizes)
prints the count of its least-hit bin followed by the number of bins
reached, so it counts only once every bin is hit in one test. Frame points
count frames delivered whole and without ``err``. A start after terminate
has its start block directly after a terminate block in the stream with
markers removed, and a start in a marker gap lies in the round after a
marker round. The stamp points count stamps that are not invalid and lie
within 5 ns of the model, in an epoch other than that of the port's
previous stamp, or in the same epoch with other seconds.

============================ ==============================================================
Cover point                  Where it is reached
============================ ==============================================================
Start on each PCS lane       Random gaps in every traffic test
Each terminate type          Frame lengths of every residue mod 8 (end_to_end)
Last beat of 1 to 32 bytes   Frame lengths of every residue mod 32 (end_to_end)
Start after terminate        Gap of zero (end_to_end, throughput, latency_change)
Start in a marker gap        start_after_marker
Cancelled frame              start_then_error, fault_after_start
Dropped frame                buffer_full, frames_65
Truncated frame              max_len
Parity error on a frame      parity_deskew, parity_frame
Stamp in a new epoch         time_step, latency_change
Stamp across a rollover      seconds_rollover
Degraded or invalid stamp    Every test before settling, fault tests
Port fault and realignment   deskew_limit, lane tests, fault_after_start
Gray jump counted            lane_reset_earliest, reset_lane, lane_clock_stop
============================ ==============================================================

6. Running
==========

Both the simulator and Verilator run the testbench. The file list is
``rtl/mtsu.f`` followed by ``dv/tb/tb_top.f`` and the model source
``dv/model/mtsu_model.c``, with ``tb_top`` as the top, ``-GNPORTS`` and
``-GDESKEW`` from the list and ``+TEST`` and ``+SEED`` as plusargs. The
model self-check is built with a C compiler from ``mtsu_model.c`` and
``mtsu_model_check.c`` and takes a seed and a ppm offset.

7. Status
=========

The measured figures below come from a run of the whole list in both
simulators with Verilator's initial state left at zero. The model
self-check passes for seeds 1 to 4 at +80 and -100 ppm. The following table
gives the figures.

============================== ====================================================
Figure                         Measured
============================== ====================================================
Stamp accuracy (2 ports,       10,603 stamps, 100 % within 400 ps, worst valid
+100 and -100 ppm, skew to 64  stamp 28 ps, rms error 5 to 8 ps
blocks)
Stamp accuracy with unequal    3,320 stamps per seed, 100 % within 400 ps, worst
physical lane delays           26 ps
Throughput, 64-byte frames     156 Mpps per port delivered, no drop, TREADY low
                               one cycle in four
Lane fault recovery            Valid stamps 7.4 us after the lane returns (limit
                               26.2 us at an interval of 1,024 blocks), also at
                               +100 ppm
65-byte frames                 About 0.5 % dropped and counted, every delivered
                               frame with its own stamp
Latency or asymmetry change    New epoch within 35 cycles of the write
============================== ====================================================

After the reset, time base, PPS and slip checks were changed, the whole
list was run again with ``make test``. Every test passed in both simulators,
98 runs in all. Verilator started the top-level tests from a zero state and
the unit tests from a random state (``+verilator+rand+reset+2``). The
four-state simulator starts every test from X.

No test fails. The ``marker_parity`` failure of an earlier run came from the
scoreboard, which paired a frame that ended with ``err`` with a later frame of
the same length. An altered frame now pairs only where its stamp also fits,
and the parity errors are injected once the earliest lane's marker is in its
ring, so that the marker round itself carries one.

8. Planned tests
================

Reference capture and the servo are not built, so their tests are planned
but not written. Each follows a rule of the interface specification,
section 8. The following table lists them.

========================= ===================================================
Test                      Stimulus and expected result
========================= ===================================================
servo_convergence         From a 20 us offset and 50 ppm frequency error, a
                          1 us step threshold and 2 ns of reference noise,
                          one step and then an error under 5 ns within 20
                          updates, with no second step
servo_step_after_lock     Converged at 50 ppm, the reference phase moves by
                          20 us. One step, the frequency term stays at
                          50 ppm, and no second step follows
servo_holdover_step       Holdover with a 50 ppm frequency term, then a 3 us
                          offset. One step and no second one
servo_source_switch       PPS selected and dead, the servo in holdover. A
                          write selecting the mailbox applies at once, and
                          mailbox offsets steer the clock
pps_phase_jump            The reference phase jumps. The anchor moves after
                          K consistent pulses and the servo leaves holdover
pps_near_edge             PPS edges within 200 ps of a core edge, with a
                          random one-cycle synchronizer delay in the model.
                          Every captured time within one TDC step
mailbox_sequence          A host restart from sequence 1 and a skipped
                          number. Each is rejected once and counted, and the
                          next write in sequence is accepted
servo_interval_range      The update interval across its range, with a
                          reference period of at least 100 us
========================= ===================================================
