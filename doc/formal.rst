==========================
Melfi-TSU Formal Proofs
==========================

1. Method
=========

Five units are proved with SymbiYosys at small sizes: the single-clock FIFO
``mtsu_fifo``, the register slave ``mtsu_axil_slave``, the decoder
``mtsu_pcs_decode``, the dual-clock FIFO ``mtsu_cdc_fifo`` and the frame
output ``mtsu_frame_out`` with its writer, committer and reader. Each unit is
wrapped, unchanged, by a harness in ``formal/`` that drives its inputs, keeps
a reference state and states the properties. Under the macro ``FORMAL`` the
inputs are free, and the reset is forced in the first cycle and free after
it, so a reset may come at any later cycle, in mid-traffic included. Without the macro the
same harness is a simulation top with a random stimulus.

The FIFOs and the register slave do not look at the data they carry, so a
one-bit mark is enough to prove order. One word (or one transfer number,
chosen freely by the prover) carries a one and all others a zero. A property
that the marked word leaves at exactly its place, and that no other word
carries a one, then holds for every word. This covers loss, duplication and
reordering.

The prover reads the RTL through ``read_slang``, which accepts immediate
assertions and a clocked ``assert property`` of one expression. Every
property is therefore written twice in its harness, once in that form for
the prover and once as concurrent SVA for the simulator. The concurrent forms run
with seed 1, together with the assertions at the end of each unit.

``make formal`` runs every proof and then the five simulation runs. A proof
passes only when SymbiYosys reports PASS, which a cover task reports only
when every cover is reached. A failure, an unknown result, a timeout (120 s
per proof, 480 s for each frame output task) or a tool that cannot run fails
the target. Logs and a summary are written to ``build/formal``.

2. Proofs
=========

The following table lists the proofs. The first five are unbounded. The PDR
engine of ABC finds an inductive invariant, and the k-induction of the
dual-clock FIFO closes at depth 16. The frame output proofs are bounded
(section 5). Task ``bmc`` covers every input sequence of up to 23 cycles
from reset. Task ``drain`` runs to 24 cycles with decoder words in the first
8 cycles only, and task ``reach`` shows that its covers are met within those
24 cycles. Task ``bmc`` found an overflow of the stamp FIFO, which was
fixed (6.1).

========================= =============== ================================= ==================
Proof (file, task)        Unit            Size                              Engine
========================= =============== ================================= ==================
mtsu_fifo.sby, depth3     mtsu_fifo       DEPTH 3, WIDTH 1                  abc pdr
mtsu_fifo.sby, depth4     mtsu_fifo       DEPTH 4, WIDTH 1                  abc pdr
mtsu_axil_slave.sby       mtsu_axil_slave as built (WR_DEPTH 2, RD_DEPTH 4) abc pdr
mtsu_pcs_decode.sby       mtsu_pcs_decode as built, descrambler cut         abc pdr
mtsu_cdc_fifo.sby         mtsu_cdc_fifo   DEPTH 4, WIDTH 1, free clocks     smtbmc yices, k 16
mtsu_frame_out.sby, bmc   mtsu_frame_out  6 buffer words, 2 descriptors,    abc bmc3, 23
                                          frames up to 96 bytes, check      cycles
                                          result free
mtsu_frame_out.sby, drain mtsu_frame_out  as bmc, words in steps 0 to 7     abc bmc3, 24
                                                                            cycles
mtsu_frame_out.sby, reach mtsu_frame_out  as drain                          smtbmc boolector,
                                                                            cover, 24 cycles
========================= =============== ================================= ==================

3. Properties
=============

3.1 FIFO
--------

The reference state counts the words accepted since the last reset or flush
and, while the marked word is inside, the words ahead of it. A word accepted
in the cycle of a flush is discarded with the rest, and a word taken from
the head in that cycle counts as delivered. The following table lists the
properties.

==================== ================================================================
Property             Statement
==================== ================================================================
count_exact          ``count`` equals the reference level
count_range          The level never exceeds DEPTH
in_ready             ``in_ready`` is high exactly when the level is below DEPTH
out_valid            ``out_valid`` is high exactly when the level is not zero
mark_inside          While the marked word is inside, fewer words are ahead of it
                     than the level
mark_order           The marked word leaves after exactly the words ahead of it
no_extra             Every other word that leaves is unmarked
==================== ================================================================

3.2 Register slave
------------------

Transfers are numbered per channel modulo 8. Those whose number equals a
free constant are marked: bit 0 of AWADDR, WDATA and ARADDR, the write error
of the register side, and bit 0 of the read data it returns. Fewer than 8
transfers are ever open, so one marked transfer is open at most. The
following table lists the properties.

==================== ================================================================
Property             Statement
==================== ================================================================
reset_ready          AWREADY, WREADY and ARREADY are low while reset is asserted
reset_quiet          BVALID and RVALID are low while reset is asserted
write_pair           Each register write joins the address and data of one number
write_order          Register writes are issued in request order
b_owed               BVALID is high only while a write has both halves accepted and
                     no response
b_order              B responses come in write order, with SLVERR on the marked write
read_order           Register reads are issued in request order
r_owed               RVALID is high only while a read has no response
r_order              Each R response carries the data of the oldest open read
open_bound           At most 5 writes and 5 reads are open
b_stable             BVALID and BRESP hold while BREADY is low
r_stable             RVALID, RRESP and RDATA hold while RREADY is low
b_progress           With BREADY high, an owed B response waits at most 2 cycles
r_progress           With RREADY high, an owed R response waits at most 2 cycles
aw_progress          With BREADY high, an address whose data has been accepted
                     waits at most 2 cycles for AWREADY
w_progress           Likewise for write data and WREADY
ar_progress          With RREADY high, a read address waits at most 2 cycles
==================== ================================================================

The bound is tight, because a bound of 1 cycle fails ``r_progress``.

3.3 Decoder
-----------

The reference state is rebuilt from the outputs alone (the frame open, data
bytes seen, starts counted), so the properties hold for any input word
sequence. The following table lists the properties.

==================== ================================================================
Property             Statement
==================== ================================================================
eof_open             An eof ends a frame that is open
sof_closes           A sof while a frame is open comes with the eof of that frame
eof_first            In a word with both, the eof block is at or before the sof block
dv_in_frame          Every data block lies in an open frame, before its eof or
                     after the sof
abort_closes         After a port fault or a loss of alignment no frame is left open
cancel_empty         ``eof_cancel`` is set exactly when the frame had no data byte
cancel_pulse         ``cancel`` pulses exactly with a cancelled eof
mrk_alone            A marker word never comes with frame data or a start record
start_sof            ``start_valid`` is high exactly with a sof
start_num            Start records and sofs carry consecutive numbers from zero
==================== ================================================================

3.4 Dual-clock FIFO
-------------------

Both sides enter reset together and each leaves it on its own clock edge, as
in the lane front end. The clocks are free, so either side may run any
number of edges while the other stands. Words are numbered on each side, and
the marked word's number is kept. The following table lists the properties.
The invariants (pointers to mark_inside) close the induction, and each is a
property in its own right.

==================== ================================================================
Property             Statement
==================== ================================================================
level_range          Words written less words read never exceed DEPTH
no_phantom           A word is read only when one was written and not yet read
mark_order           The marked word is read at exactly its number, and every other
                     word read is unmarked
pointers             Binary and Gray pointers of each side match the word counts
read_chain           Write pointer, read pointer and the two synchronizer stages of
                     the read pointer stand in order, within DEPTH
write_chain          Write pointer, the two synchronizer stages of the write pointer
                     and the read pointer stand in order
slots                Every stored word still to be read is unmarked, except the marked
                     word
mark_inside          The marked word, while unread, lies between the two pointers
==================== ================================================================

3.5 Frame output
----------------

Frame starts are numbered from zero after each reset, as the decoder numbers
them. The first frame whose start comes with the free input ``pick`` high is
followed through the unit, so any frame can be the followed one, however
many frames come before it. Every data lane carries two marks in its low
bits: one for a lane of the followed frame and one for a lane of a frame
started after it. The
stamp of start n is presented in start order, never before its start, with
status valid and the same two marks in its ``frac`` field. The expected
length of the followed frame is rebuilt from its input words and cut at the
maximum frame length. A pulse on ``drop`` belongs to the frame that was open
in the writer, which is the frame open before the input word of two cycles
earlier.

The harness frames carry no FCS, and the CRC of 256-bit beats would only
slow the solver, so the result of the frame check (``done_fail`` of
``mtsu_frame_fcs``) is cut to a free input in every cycle. The simulation
run forces it to a random value instead, failing one frame in four. The
properties therefore say nothing of the CRC. They state only that the
result stays with its frame, in order and in lockstep with the stamp. The
CRC itself is checked by the frame check's own unit test. The following
table lists the properties.

==================== ================================================================
Property             Statement
==================== ================================================================
stamp_status         Every first beat on the stream carries status valid or invalid
check                The first beat of a frame carries status valid exactly when its
                     last beat has ``fcs`` clear, and a last beat with ``trunc`` has
                     ``fcs`` set
own_stamp            The marks in ``frac`` of every first beat equal the marks of its
                     data, so the followed frame carries its own stamp and no other
                     frame carries it
tag_beat             The followed frame starts on the stream only after its end was
                     written, when it was neither dropped nor cancelled, not yet
                     delivered and no newer frame had started. Each later beat
                     follows its own previous beat, and the last beat closes the
                     expected beat count, TKEEP and ``trunc``
tag_whole            Between the first and the last beat of the followed frame,
                     every beat accepted belongs to it
order                A newer frame starts on the stream only after the followed
                     frame was delivered, dropped or cancelled
drop_once            ``drop`` counts the followed frame at most once
stamp_room           A stamp never arrives while the stamp FIFO is full
start_bound          While a committed frame waits and TREADY is high, TVALID is
                     never low for 5 cycles in a row
==================== ================================================================

Together these state that every frame accepted is either delivered whole,
once and in order with its own stamp, or dropped whole and counted, or
cancelled. A frame lost before its commit is caught only once a newer frame
starts on the stream, and one lost after it by ``start_bound``. A committed frame with no frame ahead of it (its commit is the
pulse on ``frame``) therefore starts within 5 cycles of the commit when
TREADY is held high, and a frame behind others starts at most 4 idle cycles
after their last beats. The bound is tight, because a bound of 4 cycles
fails ``start_bound`` in the simulation run, and the cover run below reaches
a wait of 4 cycles.

3.6 Frame output invariants
---------------------------

The following invariants were written for an unbounded proof of the frame
output. Each is a property of the bounded proof as well, and runs as
concurrent SVA in the simulator. Those on the state of one unit stand at the
end of that unit, and the cross-unit count stands at the end of
``mtsu_frame_out``. The following table lists them.

====================== ================== ==============================================
Invariant              Unit               Statement
====================== ================== ==============================================
pointers               ``mtsu_fifo``      The write pointer is the read pointer plus the
                                          count, modulo DEPTH
tail_pointers          ``mtsu_fifo_reg``  The fill code is a thermometer, and the tail
                                          write pointer is the read pointer plus the
                                          entries behind the head
queue_pointers         writer             Write queue count and pointers agree
state_code             writer             The frame state is a named state
alloc_range            writer             Allocation and first-word pointers lie in the
                                          buffer
open_alloc             writer             While a frame is open, the allocation pointer
                                          is its first word plus its beats, and its
                                          beats do not exceed the buffer occupancy
drop_alloc             writer             While a frame is dropped, the allocation
                                          pointer stands at its first word
open_limit             writer             Beats written and beats left add up to the
                                          frame limit in beats
open_length            writer             Below the limit, the length is the beats and
                                          the lanes held, in bytes
over_length            writer             Past the limit, no beat is left or the lanes
                                          already exceed the limit
pointer_range          committer          Fetch and commit indices lie in the queue
read_range             reader             The descriptor index lies in the queue, and
                                          the beat index within the head frame
desc_reserved          ``mtsu_frame_out`` Descriptors reserved by the writer equal the
                                          records in the write queue, the frame check,
                                          the end record queue, the fetch FIFO and the
                                          descriptor queue on their way to the reader
desc_write_room        ``mtsu_frame_out`` A descriptor is written only while fewer than
                                          ``desc_depth`` descriptors wait for the
                                          reader
track, out_track       harness            The tracking state of the followed frame is
                                          consistent (started before it ends, its
                                          beat count within its length, a newer frame
                                          out only after it)
====================== ================== ==============================================

4. Assumptions and abstractions
===============================

The proofs assume the following of the environment.

* The AXI4-Lite master holds AWVALID, WVALID and ARVALID until accepted.
* The register side answers reads in order and only while one is owed, and
  it never lets two cycles in a row pass without an answer while one is
  owed. The register block, with its fixed read latency of 2 cycles, meets
  this.
* The writer of the dual-clock FIFO presents no word while ``wfull`` is high.
* The decoder words at the frame output follow the decoder's rules: the
  terminate block carries no data flag, an eof shared with a sof lies in an
  earlier block or on the start block itself with ``eof_err`` set and no
  bytes, a sof comes with an eof whenever a frame is open, and
  ``eof_cancel`` is set exactly on a frame without a data byte. Starts are
  numbered from zero after reset, and each start gets one stamp, in start
  order and never before its start. At most 64 stamps are owed at any time,
  which the stamp calculator's limit of 64 cycles from a start to its stamp
  (Melfi-TSU Microarchitecture, section 3.6) implies at one start per
  cycle. The maximum frame length is constant and at most 96 bytes.
* In the frame output tasks ``drain`` and ``reach`` (harness parameter
  ``WORD_CYCLES`` of 8), decoder words come only in steps 0 to 7 of the
  run. Stamps, TREADY and reset stay free in every cycle.

The decoder proof cuts out ``mtsu_descrambler``, so its outputs are free and
any block may decode to any type in any cycle, the first block after a
restart included. The frame output proofs cut the result of the frame check
to a free input (section 3.5). Other input fields (tags, depths, lanes) are
free inputs that no property reads.

5. Limits
=========

The decoder proof checks the framing of the output and the start records. It
does not check that every start block at the input yields a sof, nor the
data, byte counts or error flags of a frame. A decoder that dropped the
second part of a split word would still pass. Those are covered by the
decoder unit test. The register slave is proved with ``rd_rsp_err`` low, and
the FIFOs with one-bit words only, which is enough because they never look
at their data. The dual-clock FIFO is proved at DEPTH 4 with resets entered
together. A reset of one side alone is outside its use.

The frame output proofs are bounded. Steps are numbered as SymbiYosys
reports them, from the reset in step 0, and a proof of depth N checks steps
0 to N - 1. The frame check holds every end record for 7 cycles before the
committer sees it, so the followed frame reaches the stream in step 22 at
the earliest and a frame behind it in step 23. Task ``bmc`` holds every
input free to depth 23. Task ``drain`` runs to depth 24 with decoder words
in steps 0 to 7 only, so the frames started there drain through the check,
the committer and the reader while stamps, TREADY and reset stay free. All
inputs free to depth 24 passed once (section 6),
but its solver time alone was 363 s under load, too close to the time
budget of the target.

The cover run (task ``reach``, the harness of ``drain``, depth 24) must
reach every cover, and a cover not reached fails ``make formal``. The
following table gives the step in which each is first reached.

==================== ===== ==========================================================
Cover                Step  Event
==================== ===== ==========================================================
c_tag_dropped        7     ``drop`` counts the followed frame
c_buffer_full        9     The followed frame is dropped because a beat does not fit
                           in the frame buffer
c_start_wait         22    A committed frame waits 4 cycles with TREADY high
c_tag_passed         22    The last beat of the followed frame, which passed the check
c_tag_failed         22    The last beat of the followed frame, which failed the check
c_newer_after_tag    23    The last beat of a frame started after the followed frame,
                           which was delivered before it
==================== ===== ==========================================================

Few frames fit in 24 steps. The simulation run of the same harness covers
long traffic (6. Results). The data bits of a frame other than its two
marks, the ``err`` flag, the parity path and the CRC are not checked here.
The frame output and frame check unit tests cover them.

The unbounded proof of the frame output is not closed. Two tasks of the same
file try it, outside ``make formal``. Task ``prove`` (ABC PDR), run before
the invariants of section 3.6 were added, gave no answer within a limit of
25 minutes, of which ABC had about 6 minutes of processor time on the
shared machine. Task ``induct`` (k-induction, depth 6) passes its base case
and fails its induction step on ``tag_beat``. The step starts from a state
that no run from reset reaches: a beat marked as the followed frame's waits
in the output FIFO before that frame has started, and leaves the unit as a
last beat whose TKEEP, beat count or ``trunc`` does not match the frame.
The run took 146 s (77 s of processor time) on the shared machine. Neither
task was run again after the frame check was added. Closing
the induction needs invariants on the content of every store that a frame
passes through, which are not written yet. They
are the marks and fields of each entry of the write queue, the frame buffer,
the end record queue, the fetch FIFO, the descriptor queue, the descriptor
FIFO, the output FIFO and the stamp FIFO, stated against the followed frame's
position, together with the buffer occupancy against the frames held. The
prover cannot name a word of a memory (``read_slang`` refuses an unpacked
array in an assertion), so the RAM wrappers need a flop stand-in with one
packed vector for these invariants.

6. Results
==========

The following table gives the proof results of one ``make formal`` run with
three proofs side by side (``FORMAL_JOBS=3``), on a machine shared with other
jobs at a load average near 10 on 8 cores. The whole target, simulation runs
included, took about 3 min 50 s. Every proof and simulation run passed.

============================= ========== ========
Proof                         Result     Time
============================= ========== ========
mtsu_frame_out, bmc           PASS       224 s
mtsu_frame_out, reach         PASS       74 s
mtsu_frame_out, drain         PASS       121 s
mtsu_axil_slave               PASS       61 s
mtsu_pcs_decode               PASS       13 s
mtsu_fifo, depth3             PASS       7 s
mtsu_fifo, depth4             PASS       2 s
mtsu_cdc_fifo                 PASS       3 s
============================= ========== ========

In an earlier revision, before the invariants of section 3.6, a
run under heavy load saw ``mtsu_axil_slave`` pass its 120 s timeout.

The following table gives the solver time of the frame output proof by
depth, all inputs free, with the 32-entry stamp FIFO at a load average near
20. ABC
checks every step in turn, so the time at a depth includes all steps before
it. Step 22 is the first in which a frame can reach the stream, and the time
grows about threefold with each step from there. Task ``drain`` took 36 s
of solver time to depth 24 in another run, at a load average near 10.

===== ============
Depth Solver time
===== ============
17    17 s
20    24 s
21    27 s
22    40 s
23    138 s
24    363 s
===== ============

Before the frame check was added, a frame reached the stream 7 steps
sooner and the same growth began there, so 17 steps took 28 s and 18 steps
166 s.

The following table gives the simulation runs of the same target, each with
seed 1. The FIFO harness runs at DEPTH 3, and the frame output harness at
256 buffer words and 64 descriptors, the smallest sizes the unit accepts,
with frames of up to 128 bytes and a reset every 4,000 cycles.

========================= ======== ============== ===================================
Harness                   Result   Cycles         Seen
========================= ======== ============== ===================================
mtsu_fifo_props           pass     4,000          336 marked words delivered
mtsu_axil_slave_props     pass     4,000          176 marked writes, 193 marked reads
mtsu_pcs_decode_props     pass     6,000          2,396 starts, 24 aborts
mtsu_cdc_fifo_props       pass     6,000 (write)  702 marked words delivered
mtsu_frame_out_props      pass     40,000         5,836 frames delivered, 1,688 dropped,
                                                  10 followed frames delivered
========================= ======== ============== ===================================

The simulation runs include resets in mid-traffic, and the decoder run
includes port faults and losses of alignment. No proof stayed undecided.

6.1 Stamp FIFO overflow
-----------------------

With a 16-entry stamp FIFO, task ``bmc`` failed ``stamp_room`` in step 20.
The reset is held in step 0. From step 1 on, every decoder word ends the open frame and starts the next,
and the stamp of every start arrives in the next cycle. The first end record
leaves the frame check in step 13, and from then on the committer resolves
at most one frame a cycle while a new stamp arrives every cycle, so the
backlog of stamps does not shrink. In step 19 a stamp arrives while 16
stamps wait in the 16-entry stamp FIFO (``fifo_ready`` low), and it is lost.

The interface of the frame output allows a start in every decoder word and a
stamp at any time up to 64 cycles after its start, so this was a fault of
the unit, not of the harness. Before the frame check, the first record
reached the committer 7 cycles sooner and the backlog stayed below 16. The
simulation runs did not reach it, because their frames are longer. The
stamp FIFO now holds 32 entries (design document, section 4.7.4), and
``bmc`` passes.
