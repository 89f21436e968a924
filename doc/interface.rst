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
that cannot be delivered is counted. The frame check sequence of every
stored frame is checked as well, so a corruption that the PCS cannot see
(such as a data bit error that keeps its sync header, or a lane slip between
two markers) marks the frame and invalidates its stamp.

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
pps_in               in     1                            Reference 1PPS, asynchronous (section 8.1)
pps_code_in          in     8                            Time-to-digital code of pps_in (section 8.1)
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

Each port takes its mode (section 10.1) and its marker interval together,
and a change of either restarts the port. The frame in progress ends with
``err``, or is cancelled when none of its data bytes was delivered, the
deskew offsets are cleared, every marker lock of the port is dropped, and
alignment starts again on the next round in which all lanes are locked in
the new setting. Block lock is kept in PCS mode, because it does not depend
on the interval. Frames and stamps decoded before the restart keep the rules
of section 7.6, and a stamp converted after it is invalid until a complete
offset set has been measured in the new setting. A write that leaves the
port's interval as it was does not restart the port. MARKER_INTERVAL is one
register for all ports, so a write restarts every port whose interval
changes.

Payloads are descrambled with x^58 + x^39 + 1 across the aggregate stream.
Markers are removed and do not advance the descrambler. Control block types
0x1E, 0x4B, 0x78 and the eight terminate types are decoded. A start block
(0x78) opens a frame whose data begin with the next block. The preamble and
SFD are not delivered, so a frame runs from the destination address to the
FCS. The FCS is delivered and checked (section 6.3).

The following table gives what each block does inside and outside a frame.
An error block is a block with an invalid sync header, a control block of a
type not listed above, or an idle block (0x1E) whose control codes are not
all idle. Error blocks outside frames are counted one per block in
BLK_ERR_CNT.

======================== ==================================== =======================================
Block                    Outside a frame                      Inside a frame
======================== ==================================== =======================================
Data                     Error block                          Frame data
Start (0x78)             Opens a frame                        Ends the open frame with ``err`` and
                                                              opens a new one
Terminate (0x87 to 0xFF) Error block                          Ends the frame with its 0 to 7 bytes
Idle (0x1E, all idle)    Ignored                              Ends the frame with ``err``
Ordered set (0x4B)       Ignored                              Ends the frame with ``err``
Error block              Error block                          Ends the frame with ``err``
======================== ==================================== =======================================

A frame that ends with ``err`` before its first data byte is cancelled
(section 6.3).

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
marks the last beat and is low whenever TVALID is low. TVALID and all payload fields stay stable while TREADY
is low. Frames leave in arrival order.

6.2 TUSER
---------

The following table gives the TUSER layout (``mtsu_pkg::tuser_t``, 128
bits). Stamp fields are meaningful on the first beat and zero on other beats.
The error, truncation and FCS bits are meaningful on the last beat and zero
on other beats. A frame of one beat carries both sets.

========== ======== ==========================================================
Bits       Field    Meaning
========== ======== ==========================================================
15:0       frac     Stamp, fraction of a nanosecond (2^-16 ns)
45:16      ns       Stamp, nanoseconds (0 to 999,999,999)
93:46      sec      Stamp, seconds
109:94     epoch    Epoch of the time of day used for the stamp
111:110    status   0 invalid, 1 degraded, 2 valid
112        err      A decode error, port fault, parity error, truncation or
                    FCS failure touched the frame
113        trunc    The frame was cut at the maximum frame length
114        fcs      The frame failed its FCS check (section 6.3)
127:115    rsvd     Zero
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

Every stored frame is checked against its CRC-32 frame check sequence
(IEEE 802.3, clause 3.2.9) over its delivered bytes, from the destination
address through the four FCS bytes. A frame fails the check when the CRC-32
of those bytes does not leave the residue of a correct frame, when it is
shorter than 5 bytes, or when it was truncated, because truncation cuts off
its FCS. A frame that fails is delivered whole with ``err`` and ``fcs`` on
its last beat, and its stamp status on the first beat is 0 (invalid), since
its start block may have been read from the wrong place. The stamp fields
keep their values. The port's FCS_ERR_CNT and FRAME_ERR_CNT count it, and
IRQ_STATUS.FCS is set. A frame that ends with ``err`` for a decode error, port fault or
parity error in the deskew storage is checked in the same way, so it also
carries ``fcs`` whenever its delivered bytes fail. A parity error found in
the frame buffer as a beat is read sets ``err`` only, because the check
runs on the bytes as they are written. Its stamp and stamp status stay those
that the stamp calculator gave the frame's start. Dropped and cancelled frames are not
checked.

The check lies between the frame's end entering the frame buffer and its
commit to the descriptor queue, and adds 7 core cycles to the latency of
every frame. The order of frames, stamps and counts is unchanged.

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
limit register. Stamps need an applied rate below eight times the nominal
period (13.9 ns per cycle), because the stamp calculator holds the time
base elapsed over its conversion window in 32 bits.

ToD(n) and E(n) denote the time of day and the time base at core clock edge
n. The time base is never stepped. The time of day moves only by its rate,
except at a step.

The time base advances from edge n to edge n + 1 by the applied rate R(n),
which is the clamp of the rate, nominal rate and rate limit registers as
they stand after edge n - 32. A write of RATE_HI, NOMINAL_HI or RATE_LIMIT
that takes effect at edge w (section 5.1) therefore leaves R(w + 31) at the
old value and gives the new one to R(w + 32), so E(w + 33) - E(w + 32) is
the first advance at the new rate. The latency is the same for the three
registers and for writes that follow each other closely, which apply in
order, each 32 edges after its own edge. It is fixed by the time-of-day
counter, which clamps the rate in pipeline stages, adds it in short
segments to meet the core clock, and publishes the time 16 cycles after
the last add so that the PPS output sees every tick before its edge
(section 7.4.1).

The stamp calculator and the reference capture map an instant to the time
base with the rate of the edge interval that holds it, R(n) for an instant
between edges n and n + 1, so stamps (section 7.5) and captured instants
(section 8.1) keep their definitions across every change of the applied
rate. They keep a history of the last four changes for this, which bounds
the stamps they can convert (section 7.6).

APPLIED_LO and APPLIED_HI show the applied rate ahead of the time base. A
read of APPLIED_LO whose register is sampled in the cycle after edge n
(section 5.1) returns bits 31:0 of R(n + 27), the rate of the advance from
edge n + 27 to edge n + 28. The same read captures bits 43:32 of that
value, and APPLIED_HI returns them until the next read of APPLIED_LO, so a
read of APPLIED_LO followed by one of APPLIED_HI gives both halves of one
rate. For a write of RATE_HI, NOMINAL_HI or RATE_LIMIT that takes effect at
edge w, APPLIED_LO returns the old rate when it is sampled after edge w + 4
or earlier and the new rate when it is sampled after edge w + 5 or later. A
read can therefore show a new rate before the time base has taken it, but it
does not show the old rate once the time base has.

7.2 Steps and epochs
--------------------

A step adds a signed amount of seconds and nanoseconds to the time of day in
one core cycle, with carry or borrow at 10^9 ns, and advances the 16-bit
epoch by one. Software requests a step through the step registers. A change
of a port's latency or asymmetry register causes a step of size zero, which
only advances the epoch. Requests in one cycle share one step. The offset
ToD(n) - E(n) is therefore constant within an epoch, and equals the sum of
all steps since reset.

A step requested through STEP_CTRL.ISSUE or by the servo, of any size and
either sign, applies at a fixed latency. If the ISSUE write takes effect at
core edge w (section 5.1), or the servo step is issued in the cycle that
edge w ends (section 5.6), ToD(w + 58) is the last value of the old epoch
and ToD(w + 59) the first value of the new one. This holds for every step
that the step logic issues, from the first write that the register port
accepts after the release of the core reset on, because STEP_CTRL.BUSY
keeps a second step from being issued before the first has landed. A step
of size zero caused by a latency or asymmetry write has a shorter latency,
which is not specified.

7.3 Snapshot
------------

A read of the first time-of-day snapshot register captures the time of day,
time base and epoch visible in the cycle in which its read address is
accepted (ARVALID and ARREADY both high). That cycle follows core edge n,
and the values captured are ToD(n), E(n) and the epoch in force after edge n.
The other snapshot registers return the captured copy.

7.4 PPS output
--------------

7.4.1 Ticks and pulses
~~~~~~~~~~~~~~~~~~~~~~

Ticks fall where the time of day reaches a whole multiple of the period in
force, in nanoseconds (section 7.4.3). The period must divide 10^9.
``pps_out`` rises on core edge n, the last edge before the tick, where
ToD(n) < tick <= ToD(n) + R(n) counted in nanoseconds and fraction, R(n)
being the applied rate word. ``pps_code_out`` changes on the same edge to
the remaining interval, tick - ToD(n), divided by the delay step and
truncated, saturating at 255. ``pps_out`` stays high for the pulse width,
which must be at least 20 ns, counted on the time base from the tick, and
falls on the last edge before that instant. A step during the pulse
therefore does not change its width.

A pulse that rises at edge n takes its width from PPS_WIDTH and its delay
step from DELAY_STEP as they stand after edge n - 14. A write of either
register that takes effect at edge n - 14 or earlier applies to that pulse,
and a later write applies from the next pulse on. Each pulse therefore has
exactly the old width or the new one.

7.4.2 Ticks across steps
~~~~~~~~~~~~~~~~~~~~~~~~

A tick is reached only by the rate. A step forward that jumps over a tick,
or lands exactly on one, gives no pulse for it, and after a step backward
the time of day reaches the ticks after its new value again, each with a
pulse of its own. Every tick that the time of day reaches after a step
gives exactly one pulse at its instant with its code, however soon after
the step it falls. A tick reached while ``pps_out`` is still high from the
previous tick gives no pulse, and this holds too where a step backward
makes the time of day reach the same tick again during its pulse. A pulse
that ends on the edge on which the next tick's pulse rises is not still
high, so ``pps_out`` stays high and the next pulse starts on that edge. A
tick that falls within 200 core cycles after the release of the core reset
may be skipped.

7.4.3 Period changes
~~~~~~~~~~~~~~~~~~~~

The period in force changes only through a tick search. A search that
begins in cycle c (the cycle after edge c - 1) takes REF_PERIOD as it
stands after edge c - 1 and lands on edge c + 58. From that edge on, the
ticks are the multiples of its period, counted on the time of day of that
edge, and before it the ticks of the previous search stay in force. A
search for a step lands on the same edge as the step, so the stepped time
and its ticks start together. A search that is not for a step changes
neither the time of day nor the epoch. The following table gives the
cycles in which searches begin. Edge s is the edge at which a step is
requested and edge w the edge at which a REF_PERIOD write takes effect, as
in section 7.2.

======================================= ==========================================
Cause                                   Search begins in cycle
======================================= ==========================================
Release of the core reset               The first cycle after the release
Step requested at edge s                s + 1
REF_PERIOD differs from the period of   w + 1 for a write at edge w, or s + 44
the last search begun                   where w + 1 falls from s + 1 to s + 43 of
                                        a step requested at edge s
======================================= ==========================================

A search that begins within 33 cycles after an earlier search that is not
for a step replaces it, and the earlier one never lands. A search for a
step is never replaced. The following cases follow from these rules.

* A REF_PERIOD write at edge w with no step near it gives ticks of the old
  period up to edge w + 58 and of the new period from edge w + 59 on.
* A step requested at edge s with w < s <= w + 33 replaces the search of
  the write. The old period stays in force up to edge s + 58, and from edge
  s + 59 on the stepped time has the ticks of the new period.
* A REF_PERIOD write at edge w with s < w <= s + 42 waits for the step. The
  step lands on edge s + 59 with the old period, and the new period takes
  effect on edge s + 102.
* A second REF_PERIOD write at edge w2 with w < w2 <= w + 33 replaces the
  search of the first, so only the second period takes effect, on edge
  w2 + 59.

7.5 Stamps
----------

The wire time of bit j of the lane word sampled by a lane clock rising edge
at instant t is t + j x UI, where UI is that lane's clock period divided by
64. A round is the set of 20 blocks, one per PCS lane, that stand at the same
position in each lane's block sequence. Positions are counted on the wire
from the lane's last alignment marker: the block whose first sync-header bit
crosses i x 330 UI after that of the marker (66 bits of a lane that shares
its physical lane with four others) holds the marker's position plus
i. A lane that slips by whole blocks without losing block lock therefore
keeps the wire times of its positions, and only their content moves, until
its next marker faults the port (section 4.3). For a frame whose start block
is carried by PCS lane k in round r, the wire time is

  W(r) + k x 0.368 T

where W(r) is the earliest wire time of the first sync-header bit of any of
the 20 blocks of round r and T the nominal core clock period (k x 640 ps at
575 MHz). The second term places the start at its position in the aggregate
stream, so stamps rise with frame order.

The stamp is that wire time expressed on the time-of-day scale of the epoch
it carries, less the port's latency register and less its asymmetry
register (both signed nanoseconds with 16 fraction bits). Between core edges
the scale is interpolated linearly, so an instant t between edges n and n+1
maps to ToD(n) + (t - t_n) / (t_n+1 - t_n) x R(n). The epoch is the one in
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
invalid    The wire time of the start (section 7.5) lies after the edge
           whose time of day converts the stamp, or 4,710.4 core cycles
           (2^13 ns at the nominal period) or more before it.
invalid    More than four changes of the applied rate lie between the wire
           time of the start and that edge. A change lies at edge b when
           R(b - 1) differs from R(b), and it counts when edge b is at or
           before the converting edge and the wire time lies before edge b.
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

The time of day is disciplined by a servo from one of two references: the
PPS input with its time-to-digital code, or signed offsets written by a host
PTP stack into a mailbox. The reference capture unit turns each valid pulse
or mailbox write into an offset sample. The servo runs a PI loop over the
samples of the selected source, steps the time of day when the offset is
large and stays large, and otherwise slews it through the rate word. All
offsets are local time less reference time, in nanoseconds with 16 fraction
bits, so a positive offset means the local clock is ahead. Section 5.9 lists
the registers.

8.1 PPS input
-------------

``pps_in`` is asynchronous to the core clock. ``pps_code_in`` gives, in
time-to-digital converter bins, the interval d from the rising edge of
``pps_in`` to the next rising edge of ``clk`` (0 < d <= one core period). An
ideal converter has 256 equal bins over one core period. The code must be
stable from the second rising ``clk`` edge after the ``pps_in`` edge until the
next rising edge of ``pps_in``.

The input is sampled by two synchronizers, one on each edge of the core
clock. The calibrated code tells which of the two sampled the input far from
its transition, and that one gives the core edge n, the first rising edge at
or after the PPS edge. A single-edge synchronizer can be a full core cycle
wrong for a pulse near a clock edge, which the selection avoids for every
pulse phase. The captured instant of the pulse on the time base is

  C = E(n) - f(c) x R(n - 1)

where c is the code, f(c) the calibration table entry (a fraction of a core
period with 16 fraction bits) and R(n - 1) the applied rate word of the
advance from edge n - 1 to edge n, the interval that holds the pulse. The captured
time of day is ToD(m) - (E(m) - C), using the triple and epoch of the cycle
m in which the block converts it, so a step between the pulse and the
conversion gives a time of day correct in the new epoch.

8.2 Calibration
---------------

The calibration table maps each code to the middle of its bin as a fraction
of the core period. After reset it holds the ideal table, f(c) = (c + 0.5) /
256. A write of one to REF_CTRL.CAL_START starts a calibration of 2^K
samples, K being REF_CTRL.CAL_LOG2 (8 to 16). The histogram is cleared, and
then the code of every rising edge of ``pps_in`` is counted, whatever its
spacing, as long as rising edges are at least 16 core cycles apart. After
2^K edges the table becomes

  f(c) = (2 x H(c) + h(c)) / 2^(K+1)

where h(c) is the count of code c and H(c) the sum of the counts of all codes
below c. The new table replaces the old one in one cycle when it is
complete, REF_STATUS.CAL_VALID is set, CAL_DONE_CNT counts and the CAL_DONE
interrupt is raised. Until then captures use the old table. A write of
CAL_START during a calibration discards the partial histogram and starts
again, and a write of one to REF_CTRL.CAL_ABORT ends it with the old table
kept. PPS validation is suspended while a calibration runs (no pulse is
accepted, missing, early or a glitch). REF_STATUS.ANCHORED keeps its value
during the calibration, and the anchor is cleared when it ends. CAL_DONE
follows the last counted edge within 300 core cycles.

8.3 PPS validation
------------------

Validation runs while REF_CTRL.PPS_EN is set. Ticks of the reference are
expected one reference period (REF_PERIOD, shared with the PPS output) apart.
The validator keeps an anchor A and an expected instant X = A + REF_PERIOD,
both on the time base, which is never stepped, so a step of the time of day
moves neither. Each rising edge is first checked for a glitch.

* A rising edge opens a candidate pulse unless it falls within the guard
  time of the previous candidate. The candidate is decided PPS_GUARD ns after
  its rising edge, and PPS_GUARD must be at least PPS_MIN_WIDTH. Values of
  PPS_GUARD below 64 ns act as 64 ns, which covers the computation of C.
* The candidate is a glitch if ``pps_in`` fell within PPS_MIN_WIDTH ns of its
  rising edge, or if another rising edge came within PPS_GUARD ns. A glitch
  is counted (GLITCH_CNT), raises the GLITCH interrupt and yields nothing.
* With no anchor, the first candidate that is not a glitch becomes the
  anchor and is accepted.
* A candidate with \|C - X\| <= PPS_WINDOW ns is on time. It is accepted and
  becomes the anchor.
* When the time base passes X + PPS_WINDOW + 33 ns with no on-time
  candidate accepted and no candidate still open, the pulse is missing.
  MISSING_CNT counts, the MISSING interrupt is raised and X advances by one
  period, with the anchor kept. A candidate whose C lies in the window but
  whose guard time ends after X + PPS_WINDOW is therefore decided as on
  time, not as missing and early.
* Any other candidate is early. It is counted (EARLY_CNT), raises the EARLY
  interrupt and yields no offset.
* Early candidates that follow one another at one period, each within
  PPS_WINDOW of the previous one plus REF_PERIOD, form a run. The K-th
  candidate of a run, K being PPS_REANCHOR (2 to 15), becomes the anchor and
  is accepted, and REANCHOR_CNT counts. That candidate counts as accepted
  and as a re-anchor, not as early. An accepted pulse ends any run.

An accepted pulse counts ACCEPT_CNT, raises the ACCEPT interrupt and yields
the offset

  O = ToD(C) - T

where T is the nearest whole multiple of REF_PERIOD (in nanoseconds) to the
captured time of day ToD(C), the earlier one when ToD(C) lies exactly half
a period between two, so such an offset is +REF_PERIOD / 2. The ACCEPT and
REANCHOR events and the sample appear together, about 91 core cycles after
the guard time ends, and accepted pulses must be at least 76 core cycles
apart. The offset is therefore taken modulo the
reference period, and the period must be more than twice the largest offset
to be corrected (at least 100 us for a 20 us offset). REF_PERIOD must divide
10^9. The default of 10^9 ns works as well as the short periods used in
tests. Clearing PPS_EN clears the anchor and any run.

8.4 Host mailbox
----------------

The host writes the offset to MBX_OFS_LO and MBX_OFS_HI (a signed 48-bit
value, below 2^31 ns in magnitude) and then writes the sequence number to
MBX_SEQ. The write of MBX_SEQ commits the offset words as they stand when it
takes effect. Writes take effect in the order of their handshakes (section
5.1), so a host that issues the three writes in order needs no wait between
them. A commit is accepted when MBX_CTRL.EN is set and the number is one more
(modulo 2^16) than the number of the previous commit, or when it is the first
commit since the core reset or since EN was set. A write of MBX_SEQ while EN
is clear is ignored and not counted. Any other number (a repeat
or a gap) is rejected, counted in MBX_REJECT_CNT and raises MBX_REJECT.
Accepted or rejected, the number becomes the reference for the next commit,
so after a gap the host's next write in sequence is accepted again.

An accepted commit counts MBX_ACCEPT_CNT, raises MBX_ACCEPT and yields a
sample with the committed offset and the time base of the cycle in which
MBX_SEQ took effect. The servo normally takes a sample within a few cycles.
A commit accepted while the previous one is still waiting for the servo
replaces it, and the replaced sample is counted in MBX_OVERWRITE_CNT.

8.5 Servo loop
--------------

While SERVO_CTRL.EN is set the servo drives the rate word of the
time-of-day counter and requests steps, and the RATE registers have no
effect on the applied rate until EN is cleared, when the applied rate
returns to the RATE register. The servo state is cleared and the frequency
term is zero when EN is set. The servo takes the samples of the source
selected by SERVO_CTRL.SRC (0 PPS, 1 mailbox) and discards the other's.

Updates follow a grid of boundaries SERVO_INTERVAL apart on the time base.
Stale samples (section 8.7) are discarded before the grid is consulted. The
first sample of the selected source that is not stale after the servo is
enabled, leaves holdover, changes source or sees a software step is used and
starts the grid, so the next boundary is its time base plus
SERVO_INTERVAL. A later sample is used when its time base is at or past the
next boundary less the tolerance G, and the boundary then advances by SERVO_INTERVAL. If the
sample's time base is also at or past the advanced boundary less G, because
no sample came near the boundary before, the grid starts again at that
sample. Other samples are discarded, so the servo updates once per
interval. G is half of REF_PERIOD with the PPS source and one eighth of
SERVO_INTERVAL with the mailbox. SERVO_INTERVAL ranges from 10,000 ns to
4,000,000,000 ns. With the PPS source it must be a whole multiple k of
REF_PERIOD, and every k-th accepted pulse is used. The update rule is not
defined for other values. A missing pulse moves
only the update that falls on it, to the next accepted pulse, and the
updates after it stay on the grid. With the mailbox, an update takes the
first sample at or after each boundary, or up to G before it, which absorbs
the timing of a host that writes once per interval.

Each update takes one offset O (nanoseconds with 16 fraction bits) and, in
this order, does exactly one of step counting, outlier rejection or a PI
update. The terms below are signed rate-word units (ns per core cycle with
40 fraction bits), and >> is an arithmetic shift right.

1. Step counting. If \|O\| exceeds SERVO_STEP_THRESH ns, the sample counts
   toward a step. The first such sample of a run sets P to zero, so the
   applied adjustment stays at F while the run lasts, and records O1 = O.
   At the N-th consecutive such sample (N = SERVO_STEP_COUNT, 2 to 15) the
   servo steps the time of day by -O, rounded to a whole nanosecond with
   ties away from zero, and replaces the frequency term by the slope of the
   run less the adjustment applied during it:

     F = clamp(F - (((O - O1) x SERVO_SLOPE_GAIN) >> 16))

   The run count is then cleared and the prediction set to zero. Software
   sets SERVO_SLOPE_GAIN to 2^40 / ((N - 1) x interval in core cycles). A
   sample at or below the threshold ends a run without a step.
2. Outlier rejection. Otherwise, while SERVO_OUTLIER_THRESH is nonzero and a
   prediction exists, a sample with \|O - prediction\| above it is rejected,
   counted in SERVO_OUTLIER_CNT and leaves the loop unchanged. Consecutive
   rejected samples that each lie within the threshold of the previous one
   form a run, and the M-th sample of a run (M = SERVO_OUTLIER_COUNT, 2 to
   15) is accepted instead. There is no prediction after enable, holdover,
   a source change or a software step.
3. PI update. An accepted sample sets P = (-O x SERVO_KP) >> 16 and
   F = clamp(F + ((-O x SERVO_KI) >> 16)), and becomes the prediction.
   The shift applies to the product alone.

SERVO_STEP_COUNT and SERVO_OUTLIER_COUNT values of 0 and 1 act as 1, so the
first sample over the threshold steps and the first outlier is accepted.

clamp limits a value to plus or minus RATE_LIMIT. The applied rate is
NOMINAL + clamp(F + P), so the clock slews no faster than the rate limit.
Software sets SERVO_KP to kp x 2^40 / interval in core cycles, for a
proportional gain kp per update, and SERVO_KI likewise. The servo clears P
and holds F while it waits for a step to be applied.

8.6 Holdover
------------

When no sample of the selected source has arrived for SERVO_HOLDOVER ns of
the time base, the servo enters holdover: P is zero, F is frozen, any step
run is cleared, SERVO_HOLD_CNT counts and the HOLD_ENTER interrupt is
raised. The next sample of the selected source that is not stale leaves
holdover (HOLD_LEAVE) and is used as a first sample. Servo settings, SRC
included, are taken whenever the servo datapath is idle, holdover included,
so a dead source can be replaced at once and the new source's next sample
ends holdover. The holdover timer restarts in the cycle in which the servo
takes a sample of the selected source, stale or not, and when EN is set or
SRC changes. A stale sample restarts it because it shows that the reference
is present. A change of SRC also clears a step run in progress, but a servo
step already requested from the step logic is still issued. A sample that
the servo takes in the cycle in which holdover begins is handled as the
first sample after holdover, so HOLD_ENTER and HOLD_LEAVE are both raised,
unless it is stale. When RATE_LIMIT is lowered, F and the adjustment are
clamped to the new limit at the next PI update or step, and
until then the time-of-day counter's own clamp bounds the applied rate.

8.7 Steps and rate writes under the servo
-----------------------------------------

A servo step is a step of the time of day like a software step (section
7.2). It waits while STEP_CTRL.BUSY is set, and once issued it sets BUSY for
the same 64 cycles, so a software ISSUE in that time is refused with SLVERR.
While a servo step waits, the servo takes no sample, and the reference
capture holds its samples until the step is issued. A servo step in the
cycle in which a port requests a zero-size step shares one step and advances
the epoch once. The servo steps only by whole nanoseconds. Writes of RATE_LO
and RATE_HI while the servo is enabled are stored and read back and take
effect when it is disabled.

Every software step restarts the servo as described above (no prediction,
no step run, the next sample that is not stale is used and starts the grid),
with F and P kept. A software step cancels every servo step decided from a
sample that the servo took before the step landed:

* A servo step that waits when the software step takes effect is cancelled.
* A sample taken in a cycle that ends at or before the edge w of the
  software step completes its update, and any step that the update decides
  is cancelled, in whatever cycle the update ends.
* A sample taken later, up to the landing, is stale and decides nothing.

A sample is stale when it was measured against the time of day before the
last step. Let w be the edge of the last step requested through
STEP_CTRL.ISSUE or issued by the servo, as defined in section 7.2, and L =
E(w + 59) the time base of the first edge of its new epoch. Steps of size
zero from latency or asymmetry writes do not count. Because both kinds of
step hold BUSY for 64 cycles, at most one of them is in progress. A sample
of the selected source whose handshake falls in the cycle that follows edge
n is stale when

* w <= n < w + 59 (the step has not landed), or
* n >= w + 59 and the sample's time base is earlier than L.

Time bases are compared by the sign of their difference modulo 2^64. No
sample is stale before the first step after the core reset, and L is kept
across changes of SERVO_CTRL.EN and SRC. L is dropped between 2^45 ns and
2^46 ns of the time base after the landing (about 9.8 to 19.5 hours), and
no sample is stale after that.

A stale sample is discarded before the grid and the update rules. It does
not start or advance the grid, counts in no step run or outlier run, leaves
P, F and the prediction unchanged, does not leave holdover and raises no
update event. It restarts the holdover timer (section 8.6). It counts
SERVO_STALE_CNT within 16 core cycles of its handshake. A PPS sample whose
pulse came before L and whose conversion came after it is correct in the new
epoch (section 8.1) but is still discarded, because the rule looks at the
time base alone. Samples of the source that is not selected are discarded
as before and are not counted.

8.8 Bound to the reference model
--------------------------------

The reference model runs the loop above in double precision on the same
sample sequence. On every update the RTL's decision (step counted, step
taken, rejected, PI update, holdover entered or left) must equal the
model's, its step amount must be within 1 ns of the model's, and its
frequency term and applied adjustment must each be within 2^-30 ns per core
cycle (about 0.5 ppb) of the model's. The model discards the same stale
samples, so SERVO_STALE_CNT must equal its count. Captured PPS offsets must
be within 50 ps of the model's offset of the true pulse instant, with an ideal
converter or after calibration of a converter whose bins differ from the
ideal by up to half a bin.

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

10. RS-FEC receive
==================

10.1 Mode
---------

A port receives either 100GBASE-R without FEC (sections 4.1 to 4.3) or the
RS-FEC sublayer of IEEE 802.3 clause 91 in its RS(528,514) form, which
100GBASE-CR4, KR4 and SR4 links use. FEC_CTRL.ENABLE of the port page
selects the mode. It is a lane setting, and a change restarts the port as
section 4.2 gives for a change of the interval. In RS-FEC mode the restart
also drops the FEC lane lock of every lane front end of the port and the
codewords in the RS-FEC decoder, and lock and alignment start again in the
new mode. RS(544,514) and the high
symbol error ratio indication are not built. The RS-FEC hardware is the
build field ``fec`` (1 by default). A build without it reads FEC_CTRL as
zero and ignores writes to it.

10.2 Codeword
-------------

A codeword holds 528 symbols of 10 bits over GF(2^10) with the field
polynomial x^10 + x^3 + 1 and the primitive element alpha = x. Symbols are
numbered 0 to 527 in transmission order. Symbol i is the coefficient of
x^(527-i) of the codeword polynomial c(x), symbols 0 to 513 are the message
and 514 to 527 the parity, and c(x) is a multiple of

  g(x) = (x - alpha^0)(x - alpha^1) ... (x - alpha^13).

Bit b of a codeword (0 to 5279) is bit b mod 10 of symbol floor(b / 10),
where bit 0 of a symbol is the coefficient of alpha^0 and is sent first. The
message bits are codeword bits 0 to 5139.

Symbol i goes to FEC lane i mod 4, so each FEC lane carries 132 symbols, or
1,320 bits, of every codeword, and a codeword takes 51.2 ns on the wire. Lane
bit q of a codeword on FEC lane x (0 to 1319) is bit q mod 10 of symbol
4 floor(q / 10) + x. Each physical lane carries one FEC lane, in any order.
An FEC lane is cut into 20 chunks of 66 bits per codeword, chunk r holding
lane bits 66r to 66r + 65.

One codeword in every MARKER_INTERVAL / 4 is a marker codeword, whose
message begins with the alignment marker group. MARKER_INTERVAL counts PCS
blocks as in section 4.2. In this mode a port uses MARKER_INTERVAL rounded
down to a multiple of 4, and FEC_STATUS.INTERVAL_ROUNDED reads 1 while bits
1:0 of MARKER_INTERVAL are not zero. The port aligns only when the link's
interval equals the port's, so a value that rounds to another interval
leaves the port without alignment and every stamp invalid, and a value that
rounds to the link's interval works as that interval does. The group
holds the 64 bits that follow the sync header of the marker of each of the
20 PCS lanes (M0 to M2, BIP3, M4 to M6 and BIP7, bit 0 first), then 5 pad
bits. FEC lane x carries the markers of PCS lanes x, x + 4, x + 8, x + 12
and x + 16 in that order in its lane bits 0 to 319, which fills codeword
bits 0 to 1279, and the pad bits are codeword bits 1280 to 1284. The block
compares only M0 to M2 and M4 to M6 of table entries 0 to 3 and ignores the
BIP fields and the pad bits.

10.3 Transcoding
----------------

The rest of a marker codeword's message, and all of every other codeword's,
is 257-bit transcoded blocks: slot j (0 to 19) of a codeword occupies
codeword bits 257j to 257j + 256, and slots 0 to 4 of a marker codeword are
taken by the marker group. A transcoded block carries four 66-bit blocks of
the aggregate PCS stream in order, as the transmitter's PCS scrambled them.
Its bit 0 is 1 when all four are data blocks, and bits 1 to 256 are then the
four payloads. Otherwise bit 0 is 0, bits 1 to 4 are the first sync-header
bit of blocks 0 to 3 (0 for a data block, 1 for a control block), and bits 5
to 256 are the four payloads with bits 4 to 7 of the first control block's
payload removed. The block type of the first control block therefore keeps
only its first nibble, payload bits 0 to 3, in the scrambled form that the
transmitter sent.

The receiver restores the type with the x^58 descrambler of section 4.2,
which runs over the payload bits in stream order. It descrambles the kept
nibble, finds the control block type whose low nibble it is (the low nibbles
of 0x1E, 0x2D, 0x33, 0x4B, 0x55, 0x66, 0x78, 0x87, 0x99, 0xAA, 0xB4, 0xCC,
0xD2, 0xE1 and 0xFF are distinct), scrambles the type's high nibble with its
history into the removed bits 4 to 7, and then descrambles the rest of the
block. A kept nibble that names no type, or a transcoded block with bit 0
equal to 0 and no control block, gives four error blocks.

10.4 Lane lock and alignment
----------------------------

Each lane front end searches its lane for the 48 fixed bits of table
entries 0 to 3 (M0 to M2 at lane bits 0 to 23 of the marker and their
complement, M4 to M6, at 32 to 55) at every bit position, and locks on the
first full match, which is lane bit 0 of a marker codeword. It then cuts the
lane into chunks from that bit. The lane loses lock and searches again when
``lane_valid`` falls, when marker lock of the lane drops, when the port
restarts, and, while FEC_CTRL.BYPASS_IND is clear, when the port sees three
uncorrectable codewords in a row, which restarts all four lanes.

Marker lock names the FEC lane of each physical lane from the entry that
matched. A lane gains marker lock on a second matching marker chunk the port's
interval x 5 chunks after the first, or on its first marker when its
FEC lane is one that no locked lane of the port holds and the marker arrives
within the deskew window of the other lanes' markers of the same marker
codeword (the fast rule of section 4.2). Four mismatches in a row at marker
positions drop it. The port aligns when the four lanes hold FEC lanes 0 to
3, at a marker codeword on all four.

Skew at the PMA of up to the deskew depth D (D blocks of 12.8 ns, 5D chunks
of 2.56 ns) is absorbed. A port fault is raised when a lane leads the
latest one by more than 5D + 15 chunks, and its effects are those of section
4.3.

10.5 Decoding
-------------

Each codeword is decoded as the following table gives.

============================== =================================================
Case                           Result
============================== =================================================
No symbol error                Passed on.
1 to 7 symbol errors           Corrected. FEC_CORR_CNT counts the codeword and
                               FEC_SYM_CNT_x each symbol on FEC lane x.
Uncorrectable codeword         FEC_UNCORR_CNT counts it and the UNCORR interrupt
                               is set. With BYPASS_IND clear every block of the
                               codeword decodes as an error block, so a frame
                               it touches ends with ``err``. With BYPASS_IND
                               set the blocks pass as received. A start in the
                               codeword gets an invalid stamp in both cases.
Three uncorrectable in a row   With BYPASS_IND clear, the port's four lanes
                               lose lock and search again (section 10.4).
BYPASS_CORR set                Nothing is corrected, and a codeword with any
                               nonzero syndrome is uncorrectable.
Codeword buffer parity error   Every block of the codeword decodes as an error
                               block, starts in it get invalid stamps, and
                               PERR_CNT counts it.
More than 7 symbol errors that The code cannot see it. The frame check flags
decode as a codeword           the frame and invalidates its stamp.
============================== =================================================

A codeword is uncorrectable when the degree of its error locator exceeds 7
or the locator does not have exactly as many roots among the 528 symbol
positions as its degree. A run of uncorrectable codewords counts codewords
in stream order, and a codeword that decodes ends the run.

The decoder holds a codeword's first row for about 100 core cycles (99
without backpressure) before the codeword's first block reaches the
descrambler. Stamps do not include this delay, because they are taken from
chunk tags in the lane clock domain.

10.6 Stamps
-----------

Stamps keep the definition of section 7.5, with the position of the start
given in bits of the 103.125 Gb/s aggregate stream. One such bit is B = T x
0.575 / 103.125 (9.697 ps at the nominal period). In PCS mode the start of
PCS lane k is at position p = 66k, which is the k x 0.368 T of section 7.5.
In RS-FEC mode the wire time of a frame whose start block's payload bit 0
stands at codeword bit p of codeword c is

  W(c) + p x B

where W(c) is the earliest wire time of lane bit 0 of codeword c on any FEC
lane. For a transcoded block in slot j with bit 0 equal to 0 (a start block
is a control block), payload bit 0 of block m is at codeword bit 257j + 5 +
64m, less 4 when a control block precedes block m in the same transcoded
block.

The offset of FEC lane x is the time of its marker chunk less the earliest
of the four, measured at every marker codeword and replaced only when the
set is complete. The status rules of section 7.6 apply with FEC lanes in
place of PCS lanes, and a start is also invalid when its codeword is
uncorrectable, when a codeword buffer parity error touched the codeword, or
when a deskew parity error touched the chunk whose tag the stamp uses. A
deskew parity error in a marker chunk makes the offset set invalid.

Parity protects a stamp's tag while it is held in the deskew storage and,
for the codeword buffer's rows, in the RS-FEC decoder. From the deskew
reader on, the decoder keeps the chunk tags, lanes, depths and parity marks
of row 0 of each codeword in flight (up to eight codewords per port) in
registers without parity, as the tags of start records and of the stamp
pipeline are kept in both modes. An upset of one of those register bits is
not detected, and a stamp taken from it can be wrong while marked valid.

10.7 Registers
--------------

FEC_CTRL, FEC_STATUS, FEC_CORR_CNT, FEC_UNCORR_CNT and FEC_SYM_CNT_x of each
port page, and the UNCORR and FEC_ALIGN interrupt sources, belong to this
mode (section 5). A port leaves reset in PCS mode. In a build without the
RS-FEC hardware these registers read as zero and writes to them are
ignored. FEC_SYM_CNT_x counts the symbols corrected on FEC lane x, which is
symbol i mod 4 of the codeword. The existing counters keep their meaning,
and MISMATCH_i counts marker mismatches of slot 0 of physical lane l (i =
5l) in this mode.
