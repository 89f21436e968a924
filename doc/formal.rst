==========================
Melfi-TSU Formal Proofs
==========================

1. Method
=========

Six units are proved with SymbiYosys at small sizes: the single-clock FIFO
``mtsu_fifo``, the register slave ``mtsu_axil_slave``, the decoder
``mtsu_pcs_decode``, the dual-clock FIFO ``mtsu_cdc_fifo``, the frame
output ``mtsu_frame_out`` with its writer, committer and reader, and the
RS-FEC decoder ``mtsu_fec_dec`` (section 7). Each unit is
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

``make formal`` runs every proof and then the six simulation runs. A proof
passes only when SymbiYosys reports PASS, which a cover task reports only
when every cover is reached. A failure, an unknown result, a timeout (120 s
per proof, 480 s for each frame output task and 600 s for each RS-FEC
decoder task) or a tool that cannot run fails
the target. Logs and a summary are written to ``build/formal``.

2. Proofs
=========

The following table lists the proofs. The first five are unbounded. The PDR
engine of ABC finds an inductive invariant, and the k-induction of the
dual-clock FIFO closes at depth 16. The frame output proofs are bounded
(section 5), and so are the RS-FEC decoder proofs (section 7). Task
``bmc`` covers every input sequence of up to 23 cycles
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
mtsu_fec_dec.sby, timing  mtsu_fec_dec    as built                          abc bmc3, 90
                                                                            cycles
mtsu_fec_dec.sby, write   mtsu_fec_dec    syndrome, solver and search cut   abc bmc3, 42
                                                                            cycles
mtsu_fec_dec.sby, order   mtsu_fec_dec    as write, reset in step 0 only    abc bmc3, 52
                                                                            cycles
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
stamp FIFO now holds 32 entries (design document, section 4.9.4), and
``bmc`` passes.

7. RS-FEC decoder
=================

The RS-FEC decoder ``mtsu_fec_dec`` is proved as built, in its default
configuration, by the harness ``formal/fec/mtsu_fec_dec_props.sv``. The
checker ``mtsu_fec_dec_order`` of the same folder watches one block stream,
and the harness places it twice: at the decoder output (``out_valid`` with
``out_ready``) and at the write port of the block store (``cut_valid`` of
``mtsu_fec_buffer``). All tasks are bounded, and their depths are short
against the decoder's latency (section 7.5).

7.1 Harness
-----------

Rows are free, with any data, tags, depths and marks, and follow the order
that the regrouping expects: a row number below 20, and within a codeword
either row 0 or the row after the previous one, with one ``am`` flag for all
its rows. Rows may pause at any point and a row 0 may cut a codeword. After
a clear the rows may go on from the middle of a codeword. A row in the cycle
of a clear is dropped by the decoder and does not enter.

The first codeword whose row 0 enters with the free input ``pick`` high is
followed, so any codeword can be the followed one. Its chunk 0 tag, lane and
depth are free constants. Bit 0 of the chunk 0 tag marks the followed
codeword, and bit 1 of every other codeword tells whether its row 0 came
before or after the followed one's. Only row 0 of the followed codeword
carries its values. Its other rows and the other chunks of its row 0 carry
the mark of a newer codeword, so a block that took its tag from the wrong
row or lane fails the check. The followed codeword is whole once the buffer
has committed its row 19, and it is killed when a clear, or a row 0 before
its row 19, comes before its last block has left.

The decoder has no ready toward the deskew reader and takes a row in every
cycle. For this decoder, a stall therefore means a row that is lost or
written over. The proof states it as room in every store of the buffer: the
row ring has room for every row it takes, a record is free for every row 0,
and the block store and the check result FIFO have room for every write.
These hold only while ``out_ready`` falls for short spans (design document,
section 3.12), for which the specification gives no number. The harness
takes the following rule. A cycle with a row and a stalled output
(``out_valid`` high, ``out_ready`` low) adds one to a debt, a cycle without
a row and without a stall takes one off it, the debt never goes below zero,
and a clear clears it. The debt may not exceed ``STALL_MAX`` (24). In
simulation the row ring did not overflow with a limit of 56 and overflowed
with 64 (section 7.6).

7.2 Cuts
--------

No property reads block data, the ``err`` and ``bad`` marks or the marker
chunks. The following parts are therefore cut or left to fall out of the
cone of influence.

* The macros of the row ring are black boxes whose read data are free.
* The block store's macro model is replaced by ``formal/fec/mtsu_regfile_model.sv``,
  because the prover does not take ``$isunknown``. A read without ``ren``,
  or of the word being written, returns a free value, as the simulation
  model returns X.
* In tasks ``write`` and ``order``, ``mtsu_fec_syndrome``, ``mtsu_fec_keyeq``
  and ``mtsu_fec_search`` are black boxes. The search results are free, one
  in a cycle at most, and only for a codeword that the buffer holds whole and
  has no verdict for. Task ``timing`` keeps all three, and their field
  arithmetic leaves the cone.

Tasks ``write`` and ``order`` take room in the ring and the records as given,
and ``order`` also room in the block store and check FIFO. Task ``timing``
proves the first two with the real search timing, and ``write`` the other two.

7.3 Properties
--------------

The following table lists the properties. Those of the checker hold at both
places of observation. The followed codeword can be any codeword, so
``followed`` with a clear in mid-codeword states that no block of a codeword
that entered before the clear leaves after it.

==================== ================== ==========================================
Property             Task               Statement
==================== ================== ==========================================
followed             write, order       Each block of the followed codeword passes
                                        once, in slot order from 0 (from 5 for a
                                        marker codeword) to 19, with ``am`` on slot
                                        5 of a marker codeword only, with its own
                                        tag, lane and depth, only after its commit,
                                        and never after it was killed
newer                write, order       A block of a newer codeword passes only
                                        after the last block of the followed one,
                                        or after the followed one was killed
older                write, order       A block of an older codeword never passes
                                        after the first block of the followed one
store_count          order              No block leaves the decoder that was not
                                        written to the block store since the last
                                        clear
store_order          order              The nth block to leave since the last clear
                                        is the nth block written, with the same
                                        slot, ``am``, tag, lane and depth, for a
                                        write chosen freely
ring_room            timing             The row ring has room for every row taken
record_room          timing             A record is free for every codeword opened
store_room           write, timing      The block store has room for every block
check_room           write, timing      The check result FIFO has room for every
                                        codeword
verdict              timing             A search result comes only for a codeword
                                        held whole without a verdict
lag                  timing             Every committed codeword gets its search
                                        result exactly 54 cycles after its commit
                                        (55 after row 19 entered), and a codeword
                                        dropped by a clear gets none
harness, track       all                The tracking state is consistent
bound                simulation         The last block of the followed codeword
                                        leaves at most 143 counted cycles after its
                                        row 0 entered
==================== ================== ==========================================

A counted cycle for ``bound`` is one in which the followed codeword's own
rows did not pause and the output did not stall. Stalls before the followed
codeword entered delay it without being excluded, so the bound covers the
latency of the design document, section 4.5 (99 cycles from row 0 to block
0 and 19 more to block 19), and up to ``STALL_MAX`` cycles of backlog. It is
checked in the simulation runs only (section 7.5).

7.4 Tasks
---------

The following table gives the tasks of ``formal/fec/mtsu_fec_dec.sby``, all
run with ``abc bmc3``. Steps are numbered from the reset in step 0, which is
free in later steps as well except in ``order``. The earliest step of each
event assumes rows back to back from step 1 and, in the cut tasks, a search
result as soon as the verdict rule allows.

======== ================================ ===== ===================================
Task     Model                            Depth Reach within the depth
======== ================================ ===== ===================================
timing   whole decoder                    90    first search result in step 75
write    search, key equation and         42    blocks 0 to 13 of the first
         syndromes cut                          codeword written, from step 28
order    as write, reset in step 0 only   52    blocks 0 to 3 of the first codeword
                                                out, from step 48
======== ================================ ===== ===================================

Steps 28 and 48 are the earliest that the prover found for a block write and
a block out. Step 75 follows from ``lag`` with row 19 in step 20.

7.5 Limits
----------

The depths reach only the first codeword after a reset or an early clear.
No task sees a whole codeword leave, a second codeword follow it, or the row
ring fill, so these are shown only by the simulation runs. Within the depth
of ``timing`` no block reaches the output, so no stall can occur, and the
ring holds at most four committed codewords and an open one.

The tasks are bounded because every unbounded run tried gave no answer. ABC
PDR ran 5 minutes on the whole decoder with all properties, 8 minutes on it
with the room properties alone, 4.5 minutes on ``lag`` alone, 3 minutes on
the room properties with the search cut to results 54 cycles after the
commit, and 2 minutes on ``order``, each without a result. In an end-to-end
task like ``order`` the BMC time per step roughly doubles past step 50. It
took 143 s of solver time to depth 54, and step 55 was unfinished 50 s
later, on the shared machine. SMT BMC with the block store kept as an array
took 10 s per step from step 12. A task that proved the block store and
output FIFO alone, with free writes and check results, took 89 s to reach
depth 16 and was dropped. An unbounded proof needs invariants on each entry
of the block store and of the records against the followed codeword's
position.

The block data, ``err``, ``bad``, ``mrk`` and ``evt`` are not checked. The
decoder unit test checks them against its own encoder.

7.6 Results
-----------

The following table gives the decoder tasks of one ``make formal`` run with
three proofs side by side (``FORMAL_JOBS=3``), on the shared machine at a
load average near 18 on 8 cores, and of the three tasks run alone, side by
side, which took 2 min 41 s together. The whole target, the other proofs and
the simulation runs included, took 6 min 58 s, and every proof and
simulation run passed. About 3 minutes of ``timing`` under that load go to
reading and mapping the field arithmetic of the search.

============================= ========== ============ ============
Task                          Result     make formal  Alone
============================= ========== ============ ============
mtsu_fec_dec, timing          PASS       367 s        162 s
mtsu_fec_dec, write           PASS       248 s        109 s
mtsu_fec_dec, order           PASS       118 s        73 s
============================= ========== ============ ============

In the eight-core CI run of d52373f the three tasks passed in 132 s
(``timing``), 131 s (``write``) and 73 s (``order``), and the whole formal
stage, eleven proofs and six simulation runs, took 133 s.

The simulation run of the harness (seed 1, 200,000 cycles, ``STALL_MAX``
24) includes rows back to back, at the line rate and with random gaps, a
new row 0 in mid-codeword about once in 1,000 rows, a clear about once in
800 cycles and a reset every 4,000 cycles. It delivered 123,389 blocks in
6,485 codewords, delivered 37 followed codewords, saw 13 killed and followed
46 block store writes to the output. The longest counted wait was 142
cycles, and the row ring held at most 88 committed rows. The same harness
passes in Verilator with seed 1 (126,905 blocks, 43 followed codewords, 7
killed, a longest counted wait of 142 cycles). The following table gives the
harness in the event-driven simulator with larger limits on the stall debt.

========= ======== ================ ======================================
STALL_MAX Seeds    Ring peak (rows) Result
========= ======== ================ ======================================
24        1, 2     88               pass
48        1, 2     112              pass
56        1, 2     120              pass
64        1, 2     128              ``ring_room`` fails, rows written over
72        1, 2     136              ``ring_room`` fails, rows written over
========= ======== ================ ======================================

The ring peak is 64 rows plus the debt in every run, so the decoder absorbs
a stall debt of 56 but not 64 with rows back to back. The order and tag
properties held in the failing runs too, because the records and the block
store kept their room. Only the row data were lost.
