4.7 Frame output
----------------

``mtsu_frame_out`` stores each frame from the decoder in a frame buffer,
pairs it with its stamp and sends it on the port's 256-bit AXI4-Stream. It has
three parts. The writer (``mtsu_frame_writer``) realigns frame bytes to beat
boundaries and writes them to the frame buffer. The committer
(``mtsu_frame_commit``) pairs end records with stamps by start number and
writes descriptors. The reader (``mtsu_frame_reader``) fetches descriptors and
frame beats and drives the stream at up to one beat per cycle.

4.7.1 Ports
~~~~~~~~~~~

The following table lists the ports. Event outputs pulse for one cycle.

============= ====== ================ ==============================================
Port          Dir    Type             Meaning
============= ====== ================ ==============================================
clk           in     logic            Core clock
rst_n         in     logic            Core reset, active low
max_len       in     [LEN_W-1:0]      Length limit in bytes, sampled at each start
in_valid      in     logic            Decoder word valid, no backpressure
in            in     dec_word_t       Decoder word (section 3.4)
stamp_valid   in     logic            Stamp valid, no backpressure
stamp         in     stamp_t          Stamp with its start number (section 3.6)
axis_req      out    axis_req_t       tdata, tkeep, tlast, tuser and tvalid
axis_rsp      in     axis_rsp_t       tready
frame         out    logic            A frame was committed to the descriptor queue
frame_err     out    logic            The committed frame carries err
drop          out    logic            A frame was dropped
trunc         out    logic            The committed frame was truncated
resync        out    logic            A stamp number ran ahead of its frame
perr          out    logic            A beat read from the buffer failed parity
============= ====== ================ ==============================================

4.7.2 Writer
~~~~~~~~~~~~

The first byte of every frame is placed at byte 0 of its first beat. A frame's
data begin at the block after ``sof_blk``, which may be in the next word. Each
word adds up to four 8-byte lanes to the open frame (its data blocks and the
bytes of its terminate block), and a word that ends one frame and starts the
next also hands up to three lanes to the new frame. The writer packs these
lanes behind the lanes already held and emits a beat whenever four lanes are
full, and the partial last beat at the frame's end. Beats beyond the last byte
are don't-care and are masked by ``tkeep``.

A word can complete two beats at a frame's end, but the frame buffer takes one
write per cycle, so beats pass through a write queue of four entries. The end
of every frame also takes one queue entry, either with its last beat or on its
own. The end record of a published frame is written when that entry leaves
the queue, so a descriptor never points at a beat that is still in the queue.

The frame buffer is a ring of ``CFG.frame_words`` words of 256 data bits and
8 even-parity bits, one for each 32-bit lane. The writer allocates a word when
a beat enters the queue. The reader releases a word when it issues the read
of that word.

4.7.3 Drops, truncation and cancels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame is dropped whole when one of the following occurs:

* a beat of the frame does not fit in the frame buffer,
* the write queue cannot take the beats of a word and still hold one entry
  for the frame's end,
* at the frame's end, ``CFG.desc_depth`` descriptors are already reserved.

A descriptor is reserved at a frame's end and released when the reader
fetches it. On a drop the allocation pointer returns to the frame's first
word, the rest of the frame is discarded up to its end, ``drop`` pulses once
and the frame's stamp is discarded. A frame longer than the frame buffer is
always dropped.

A frame longer than its limit is truncated to exactly that many bytes and
carries err and trunc. The rest of it is discarded up to its end. The limit
is ``max_len`` taken at the frame's start, and a value below 64 is taken as
64. A frame that ends with ``eof_cancel`` is discarded without a drop count,
because the decoder counts cancels, and its stamp is discarded. A frame that
ends with no data bytes is treated in the same way.

4.7.4 Committer
~~~~~~~~~~~~~~~

Stamps wait in a 16-entry FIFO. Every frame resolves in start order, either
as an end record in the end record queue or as a discard. The committer
compares the stamp at the head of the FIFO with the oldest end record that has
no stamp yet:

* equal numbers commit the frame with that stamp,
* a stamp older than the record, or older than every unresolved frame when no
  record waits, belongs to a discarded frame and is dropped,
* a stamp ahead of the record pulses ``resync`` and commits the frame with
  zero time fields and status invalid, and the stamp stays for the next frame.

A stamp ahead of its frame cannot occur with a correct decoder and stamp
calculator, and an assertion flags it. Stamps may arrive before or after the
frame's end. The end record queue and the descriptor queue each hold
``CFG.desc_depth`` entries and share one index, so the committer never
stalls.

End records are read ahead into a 4-entry fetch FIFO at up to one per cycle,
and the committed descriptor is registered before it is written. No RAM
output reaches a RAM input in the same cycle, and the committer resolves up
to one frame per cycle. While no record waits in the fetch FIFO, a stamp is
compared with the resolved number only after every written end record has
been fetched, because that number already counts the records in flight. The
commit pointer seen by the reader moves with the descriptor write, so a
descriptor can be fetched at the earliest in the fifth cycle after its end
record is written.

4.7.5 Reader and TUSER
~~~~~~~~~~~~~~~~~~~~~~

The reader prefetches up to four descriptors and keeps up to four beats in an
output FIFO, counting reads in flight, so the one-cycle RAM latency costs no
throughput. ``tvalid`` and the beat stay unchanged until ``tready`` is high.
``tkeep`` has all 32 bits set except on a partial last beat, where it has the
low ``len mod 32`` bits set. The following table gives the TUSER fields.

========== ====== ============================================================
Field      Beat   Value
========== ====== ============================================================
sec        first  Stamp seconds
ns         first  Stamp nanoseconds
frac       first  Stamp fraction of a nanosecond
epoch      first  Time-of-day epoch of the stamp
status     first  Stamp status (invalid, degraded, valid)
err        last   Decode error, decoder parity error, truncation or buffer parity
trunc      last   Frame truncated at its limit
rsvd       all    Zero
========== ====== ============================================================

Fields are zero on the beats where they are not listed, and a one-beat frame
carries both sets. Every beat is checked against its parity as it is read. A
failure pulses ``perr`` once for that beat and sets err on the frame's last
beat. It does not pulse ``frame_err``, which is counted at commit.

4.7.6 Storage
~~~~~~~~~~~~~

The following table lists the storage, with widths for the default build.

================= ======================= ======= =================================
Store             Depth                   Width   Kind
================= ======================= ======= =================================
Frame buffer      ``CFG.frame_words``     264     ``mtsu_ram_1r1w``
End record queue  ``CFG.desc_depth``      50      ``mtsu_ram_1r1w``
End record fetch  4                       50      ``mtsu_fifo``
Descriptor queue  ``CFG.desc_depth``      146     ``mtsu_ram_1r1w``
Write queue       4                       318     flops
Stamp FIFO        16                      128     ``mtsu_fifo``
Descriptor fetch  4                       146     ``mtsu_fifo``
Output FIFO       4                       417     ``mtsu_fifo``
================= ======================= ======= =================================

4.7.7 Rates
~~~~~~~~~~~

A 64-byte frame takes two beats, so back-to-back 64-byte frames at line rate
use 52 % of the output cycles and are all delivered with ``tready`` low one
cycle in four. Frames of 65 and 66 bytes take three beats and need about
76 % of the cycles at line rate, so under the same backpressure the buffer
slowly fills and some of them are dropped and counted. Every delivered frame
keeps its own stamp.

4.7.8 Reset
~~~~~~~~~~~

``rst_n`` clears all pointers, counters and queues. ``tvalid`` is low while
the reset is asserted, frames in flight are lost without a count, and a word
in the first cycle after release is accepted. Start numbers are expected to
restart from zero, as the decoder shares the reset.

4.7.9 Verification
~~~~~~~~~~~~~~~~~~

The unit testbench drives decoder words and stamps directly and checks every
byte, ``tkeep``, ``tlast``, TUSER and the event counts against its own model
of the expected frames. Delivered frames are matched to expected frames by
stamp, and the frames skipped over must equal the ``drop`` count. The
following table lists the scenarios. Each runs in both simulators with the
default build and with a 300-word buffer and 100-entry descriptor queue.

=========================== =====================================================
Scenario                    Checks
=========================== =====================================================
64-byte line rate           4,000 frames, ``tready`` low one cycle in four, no drop
65-byte line rate           15,000 frames, same backpressure, drops counted
Random length               1 to 2,000 bytes, cancels, decode and parity errors
Truncation                  Limit 700, lengths around the limit
Parity flips                Random bit flips in the buffer under traffic
Directed parity             One data and one parity flip, exact ``perr`` count
Overload                    Stalled output at full input rate
Resync                      One stamp withheld, one ``resync``
Reset in traffic            Reset mid-frame, a start in the first cycle after it
=========================== =====================================================

The unit alone has been synthesized at the slow corner. It meets the clock
by the layout estimate of synthesis (+25 ps). Under ideal clocks with wire
loads by fan-out, the stamp FIFO pop path misses by 2 ps. Layout has not been
run.
