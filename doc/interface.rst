=====================================
Melfi-TSU Interface Specification
=====================================

1. Function
===========

Melfi-TSU receives up to four 100GBASE-R ports, each on four SerDes lanes,
and delivers every frame on a 256-bit AXI4-Stream with a time stamp on its
first beat. The stamp gives the instant at which the start of the frame
crossed the receive PMA, corrected for the skew between PCS lanes, on the
block's own time-of-day scale. The time of day is kept by an internal counter
with a programmable rate and atomic steps, and each step starts a new epoch
that every stamp carries. A 32-bit AXI4-Lite port reaches the registers.

The block implements the 100GBASE-R receive PCS without FEC: block lock,
alignment marker lock against a programmable marker table, lane deskew and
reordering, descrambling and 64b/66b decoding. It drops no frame silently.
Every error that the PCS detects marks the frame it touched, and every frame
that cannot be delivered is counted. The FCS is not checked, so a corruption
that the PCS cannot see (such as a lane slip between two markers) is left to
the FCS check of the host.

2. Ports
========

2.1 Port list
-------------

The following table lists the ports of ``mtsu_top``. P is the port count of
the build and lanes are numbered 0 to 3 within a port.

==================== ====== ============================ ==================================================
Port                 Dir    Width                        Description
==================== ====== ============================ ==================================================
clk                  in     1                            Core clock, 575 MHz
rst_n                in     1                            Core reset, active low, asynchronous assertion
lane_clk             in     P x 4                        Recovered lane clocks, 402.83 MHz
lane_rst_n           in     P x 4                        Lane resets, active low, asynchronous assertion
lane_valid           in     P x 4                        CDR lock, sampled by the lane clock
lane_data            in     P x 4 x 64                   Lane words, bit 0 first on the wire
rx_axis_req          out    P x ``axis_req_t``           AXI4-Stream master per port (TVALID, TDATA, TKEEP,
                                                         TLAST, TUSER)
rx_axis_rsp          in     P x ``axis_rsp_t``           TREADY per port
axil_req             in     ``axil_req_t``               AXI4-Lite requests (AW, W, B ready, AR, R ready)
axil_rsp             out    ``axil_rsp_t``               AXI4-Lite responses
pps_in               in     1                            Reference 1PPS (reserved, see section 8)
pps_code_in          in     8                            Time-to-digital code of pps_in (reserved)
pps_out              out    1                            1PPS output
pps_code_out         out    8                            Delay-line code of pps_out
irq                  out    1                            Level interrupt, active high
==================== ====== ============================ ==================================================

The bus structs are type parameters of ``mtsu_top`` with defaults in
``mtsu_pkg``. A replacement struct must keep the field names. The build
parameters are fields of ``mtsu_pkg::cfg_t`` (ports 1 to 4, deskew depth 16
to 128 blocks, frame buffer 256 to 1024 words, descriptor queue 64 to 256
frames).

2.2 Clocks
----------

The core clock runs all core logic, the time-of-day counter, the streams and
the register port. Each lane clock runs at 25.78125 GHz / 64 and may be up to
100 ppm away from the core clock. The four lane clocks of one port run at one
frequency with unrelated phases. A lane clock may stop, which the block
treats as a loss of that lane.

3. Resets
=========

3.1 Core reset
--------------

``rst_n`` clears all core state: alignment, frame and descriptor buffers,
counters, registers (to their reset values), the time of day and the time
base. It is released synchronously to the core clock inside the block.
AWREADY, WREADY, ARREADY and every TVALID are low while ``rst_n`` is low and
until the second rising clock edge after its release. The lane front ends keep running
during a core reset alone, but their blocks are discarded until the core side
is out of reset. After the release every port is disabled, as after power-up.

3.2 Lane reset
--------------

A lane reset alone restarts that lane's front end: its block lock, its bit
demultiplexer and its lane cycle counter. The port loses alignment at once
(a port fault is counted), the frame in progress ends with an error, and the
lane's tracker restarts acquisition. When the reset ends, the lane regains
block lock, its PCS lanes regain marker lock on their first marker that falls
within the deskew window of the other lanes, the port realigns and valid
stamps resume once the tracker has settled and a complete set of deskew
offsets has been measured. Other ports are not affected.

3.3 Access after reset
----------------------

A register access presented in the first cycle in which AWREADY or ARREADY
can be high after a core reset completes normally and sees reset values. A
lane reset does not affect the register port.

4. Receive lanes
================

4.1 Lane words
--------------

Each lane clock edge samples one 64-bit word, bit 0 first on the wire.
``lane_valid`` low marks the lane as without CDR lock, and its slots lose
block lock. Each physical lane carries five PCS lanes interleaved bit by bit.
Which PCS lanes a physical lane carries, and in which bit phase, is found by
the block and may change at every relock.

4.2 PCS subset
--------------

Blocks are 66 bits, sync header first. Block lock follows the usual
sync-header search with the thresholds of section 5. Alignment markers are
recognized by the 20-entry marker table, which firmware must load before it
enables a port. Entry k holds M0 (bits 7:0), M1 (15:8) and M2 (23:16) of PCS
lane k. A marker carries M4 to M6 as the complement of M0 to M2 and its BIP
bytes are not checked. The marker interval register gives the number of
blocks per PCS lane from one marker to the next. It must be at least 256 and
more than twice the deskew depth plus 8 (the standard value is 16384).

Payloads are descrambled with x^58 + x^39 + 1 across the aggregate stream.
Markers are removed and do not advance the descrambler. Control block types
0x1E, 0x4B, 0x78 and the eight terminate types are decoded. A start block
(0x78) opens a frame whose data begin with the next block. The preamble and
SFD are not delivered, so a frame runs from the destination address to the
FCS. The FCS is delivered and not checked.

4.3 Skew and faults
-------------------

Skew between PCS lanes at the PMA of up to the deskew depth in blocks is
always absorbed. A port fault is raised when the skew of a lane exceeds the
deskew depth plus three blocks, when the blocks of one round disagree on
being a marker position, or when any PCS lane of the port loses marker lock.
A port fault ends the frame in progress with an error (or cancels it when no
data byte was delivered), clears the deskew offsets and restarts alignment
on the next round in which all 20 PCS lanes are locked with distinct lane
numbers.

A marker whose content does not match its table entry, on a lane that is in
marker lock, is treated as a marker by position. It is removed, the mismatch
is counted, and no frame is lost. Four consecutive mismatches drop that
lane's marker lock. A lane in marker lock has slipped when its expected
marker position holds a data block,
or when its own marker appears at any other position. It then loses marker
lock at once, which faults the port.

5. Registers
============

.. include:: registers.rst

6. Frame output
===============

6.1 Beats
---------

Each port has one AXI4-Stream master with a 256-bit TDATA. Byte 0 of a frame
(the first destination address byte) is ``tdata[7:0]`` of its first beat.
TKEEP marks valid bytes and is all ones except on the last beat, where it
marks the low ``length mod 32`` bytes (all ones when that is zero). TLAST
marks the last beat. TVALID and all payload fields stay stable while TREADY
is low. Frames leave in arrival order.

6.2 TUSER
---------

The following table gives the TUSER layout (``mtsu_pkg::tuser_t``, 128
bits). Stamp fields are meaningful on the first beat and zero on other beats.
The error and truncation bits are meaningful on the last beat and zero on
other beats. A frame of one beat carries both.

========== ======== ==========================================================
Bits       Field    Meaning
========== ======== ==========================================================
15:0       frac     Stamp, fraction of a nanosecond (2^-16 ns)
45:16      ns       Stamp, nanoseconds (0 to 999,999,999)
93:46      sec      Stamp, seconds
109:94     epoch    Epoch of the time of day used for the stamp
111:110    status   0 invalid, 1 degraded, 2 valid
112        err      A decode error, port fault, parity error or truncation
                    touched the frame
113        trunc    The frame was cut at the maximum frame length
127:114    rsvd     Zero
========== ======== ==========================================================

6.3 Drops and errors
--------------------

A frame is dropped whole when the frame buffer or the descriptor queue
cannot take it. Its stamp is discarded and the port's drop counter counts
it. A frame longer than the maximum frame length is cut at that length, ends
with ``err`` and ``trunc``, and the rest of it is discarded. A frame that
ends before its first data byte (a start block followed by a terminate block
without data, by an error block, or by a port fault) is cancelled. It never
appears on the stream, and the cancel counter counts it. A parity error in
the deskew or frame storage sets ``err`` on the frame it touched. A frame
whose start block, or the block before it in the aggregate stream, is read
with a parity error may be lost, because the descrambler carries the error
into the next block. It is then counted only as a block error.

Back-to-back 64-byte frames use 52 % of the output cycles, so they are all
delivered with TREADY low one cycle in four. Frames of 65 to about 70 bytes
at line rate need three beats each, more than 75 % of the cycles, so under
that backpressure some of them are dropped and counted. Every delivered frame
keeps its own stamp in every case.

7. Time
=======

7.1 Formats and counters
------------------------

The time of day has 48-bit seconds, 30-bit nanoseconds and a 16-bit fraction
of a nanosecond, with 24 further fraction bits inside. The time base is a
binary count of nanoseconds with 48 integer and 40 fraction bits, of which
the upper 64 bits (48.16) are visible. Both are zero after the core reset and
start to advance within 32 core cycles of its release, because the adders are
pipelined. From then on they advance on every core clock edge by the applied
rate word, nanoseconds per core cycle with 40 fraction bits. Software and
testbenches anchor the two scales with a snapshot (section 7.3). The applied rate is the
rate register clamped to the nominal rate register plus or minus the rate
limit register.

ToD(n) and E(n) denote the time of day and the time base at core clock edge
n. The time base is never stepped. The time of day moves only by its rate,
except at a step.

7.2 Steps and epochs
--------------------

A step adds a signed amount of seconds and nanoseconds to the time of day in
one core cycle, with carry or borrow at 10^9 ns, and advances the 16-bit
epoch by one. Software requests a step through the step registers. A change
of a port's latency or asymmetry register causes a step of size zero, which
only advances the epoch. Requests in one cycle share one step. The offset
ToD(n) - E(n) is therefore constant within an epoch, and equals the sum of
all steps since reset.

7.3 Snapshot
------------

A read of the first time-of-day snapshot register captures the time of day,
time base and epoch visible in the cycle in which its read address is
accepted (ARVALID and ARREADY both high). That cycle follows core edge n,
and the values captured are ToD(n), E(n) and the epoch in force after edge n.
The other snapshot registers return the captured copy.

7.4 PPS output
--------------

Ticks fall where the time of day reaches a whole multiple of the reference
period register in nanoseconds (the period must divide 10^9). ``pps_out``
rises on core edge n, the last edge before the tick, where ToD(n) < tick <=
ToD(n+1) counted in nanoseconds and fraction. ``pps_code_out`` changes on the
same edge to the remaining interval, tick - ToD(n), divided by the delay
step register and truncated, saturating at 255. ``pps_out`` falls by the same
rule on the last edge before the tick plus the PPS width register, which must
be at least 20 ns. A tick that falls within 200 core cycles after the
release of the core reset or after a step of nonzero size may be skipped.

7.5 Stamps
----------

The wire time of bit j of the lane word sampled by a lane clock rising edge
at instant t is t + j x UI, where UI is that lane's clock period divided by
64. A round is the set of 20 blocks, one per PCS lane, that stand at the same
position in each lane's block sequence. For a frame whose start block is
carried by PCS lane k in round r, the wire time is

  W(r) + k x 640 ps

where W(r) is the earliest wire time of the first sync-header bit of any of
the 20 blocks of round r. The second term places the start at its position
in the aggregate stream, so stamps rise with frame order.

The stamp is that wire time expressed on the time-of-day scale of the epoch
it carries, less the port's latency register and less its asymmetry
register (both signed nanoseconds with 16 fraction bits). Between core edges
the scale is interpolated linearly, so an instant t between edges n and n+1
maps to ToD(n) + (t - t_n) / (t_n+1 - t_n) x rate. The epoch is the one in
force when the block converts the stamp, which is after the frame's start
crossed the PMA, so a step between the two gives a stamp correct in the new
epoch.

7.6 Stamp status
----------------

The following table gives the stamp status rules.

========== ================================================================
Status     Condition
========== ================================================================
invalid    The tracker of the physical lane that carried the start is not
           acquired, or restarted after the start crossed the PMA.
invalid    The port has no valid set of deskew offsets (none measured since
           alignment, a marker parity error, or a tracker restart in the
           port since the last complete set).
invalid    A parity error touched the start block, or the deskew offset of
           the lane disagrees with the ring depths by more than the coarse
           check tolerance.
degraded   The lane's tracker or the offset set is degraded (fit poor or
           still settling).
valid      Otherwise.
========== ================================================================

The accuracy targets apply after 65,536 core cycles of settling, with lane
clocks up to 100 ppm off the core clock and skew up to 64 blocks: 99.9 % of
stamps fall within 400 ps of the wire time defined above, and no stamp
marked valid is off by more than 800 ps. After a physical lane loses lock
for 1,000 blocks and returns, valid stamps resume within two marker
intervals.

8. Reference capture and servo
==============================

The PPS input, its time-to-digital code, the host offset mailbox and the
servo are not built in this release. ``pps_in`` and ``pps_code_in`` are
ignored, and the rate and step registers are driven by software only. The
following rules bind the units when they are built.

* The PPS input is sampled on both core clock edges, and the time-to-digital
  code selects the sample taken far from the input transition, from which
  the coarse cycle is derived. A single-edge synchronizer with a fixed delay
  can be wrong by a full core cycle for pulses near a clock edge.
* Pulses are validated against an anchor held in the time base, so a step
  of the time of day does not move it. After K consecutive pulses that agree
  with one another at one-period spacing but not with the anchor, the anchor
  moves to them.
* Offsets are taken modulo the reference period, so the period must be well
  above twice the largest offset to be corrected.
* A mailbox sequence number that repeats, or is not one more than the last,
  is rejected and counted, and becomes the reference for the next write.
* A step is taken only when the offset exceeds the step threshold on N
  consecutive samples, N at least 2. At a step the frequency term is
  replaced (not incremented) by the slope of those samples less the rate
  adjustment applied while they were taken. Samples that count toward a
  step bypass the outlier test and the PI update.
* Servo settings, including the selected source, take effect whenever the
  servo datapath is idle, including in holdover, so that a dead source can
  be replaced at once.

9. Ordering and concurrency
===========================

Frames, their stamps and their descriptors stay in lockstep under any
backpressure. Each frame has exactly one stamp, stamps leave in frame order,
and within one epoch the stamps of one port never decrease. Ports are
independent, and no order is defined between frames of different ports.

A register event and a read of its counter in one cycle return the value
before the event. The outcomes for requests that meet on one register are
given with the register map in section 5. A step requested in the cycle in
which a port requests a zero-size step is applied once and advances the
epoch once. A snapshot captured in the cycle after a step's edge shows the
stepped time and the new epoch.
