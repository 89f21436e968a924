4.2 Marker lock
---------------

Each physical lane has one ``mtsu_marker_lock`` engine in the core clock. It
takes at most one block per cycle and keeps the state of all five slots in
registers, so blocks of any slot may follow each other in any order. Every
block leaves ``out_blk`` exactly four cycles after it entered, in order, with
the ``marker`` flag added. The pipeline stages are listed in the following
table.

===== ====================================================================
Stage Work
===== ====================================================================
1     Input register
2     Compare M0 to M2 with all 20 table entries, and M4 to M6 with their
      complement
3     Encode the matching entry (the lowest one if several match), and test
      it against ``port_held``
4     Slot state update, ``out_blk``, ``marker_seen`` and ``mismatch``
===== ====================================================================

A slot holds a lock flag, its lane number, a candidate lane, a count of
blocks since its last marker, a flag that marks the next block as the
expected marker position, and a count of consecutive mismatches. A block is
a marker by content when it is a control block whose M0 to M2 equal a table
entry and whose M4 to M6 are their complement. The BIP bytes are not
checked. The lock rules are given in the following table, where the interval
is ``marker_cfg.interval`` and a block at the expected position is the
interval-th block after the previous marker of that slot.

============================================== =================================================
Event                                          Action
============================================== =================================================
Unlocked slot, marker by content               Candidate for that lane, count restarts
Candidate lane again at the expected position  Lock on that lane
Marker by content with ``round_open`` high     Lock at once (fast relock) if the lane is not
                                               in ``port_held``
Expected position without the candidate lane   Candidate dropped
Locked slot, own marker at expected position   ``marker`` set, ``marker_seen`` pulses, count
                                               restarts
Locked slot, other control or invalid header   ``marker`` set, ``marker_seen`` and
                                               ``mismatch[s]`` pulse, mismatch count advances
Fourth consecutive mismatch                    Lock dropped at that block
Locked slot, data block at expected position   Slip, lock dropped at that block, ``marker``
                                               clear
Locked slot, own marker anywhere else          Slip, lock dropped at that block, ``marker`` set,
                                               candidate for that lane, count restarts
``blk_lock[s]`` low                            Slot cleared at the next edge
``marker_cfg.interval`` changes                Every slot cleared at the next edge
============================================== =================================================

A locked slot marks the block at its expected position unless it is a data
block, so a line error in one marker costs one mismatch and no frame. A bit
error in the sync header of a marker gives an invalid header (00 or 11),
which is a mismatch as well. A data block at that position, or the slot's
own marker elsewhere, shows that the PCS lane has moved by whole blocks with
block lock held. The slot then leaves marker lock at that block, and neither
``mismatch`` nor ``marker_seen`` pulses. The deskew unit faults the port on
the lock drop, whereas a counted mismatch would let misaligned frames through
for up to four marker intervals. A slot that slipped earlier keeps its marker
as a candidate and does not relock on it even with ``round_open`` high, so
the lock drop is always seen. A slot that slipped later relocks on its
displaced marker by the usual rules.

An unlocked slot marks a block by content. ``map`` and ``held`` come from the
slot registers and change at the same edge as the ``out_blk`` of the block
that caused the change. ``held`` is the OR of the one-hot lane numbers of the
locked slots. A change of the interval register clears every lock because
the expected positions were counted against the old value.

``mtsu_marker_round`` raises ``round_open`` at the edge after the first
``marker_seen`` of any engine of the port while it is low, and holds it for
(``CFG.deskew_depth`` + 3) x 8 core cycles. Further ``marker_seen`` pulses
inside the window do not extend it. Fast relock therefore needs a locked
lane whose marker of the same round arrived earlier, so after a reset the
first lock of every slot takes two markers, and a lane that returns from a
fault locks on its first marker unless its markers lead every other lane of
the port.

4.4 Descrambler and decoder
---------------------------

``mtsu_pcs_decode`` accepts one ``dsk_word_t`` per cycle into a two-word
FIFO, which keeps ``in_ready`` a register output. The word at the head of
the FIFO is descrambled and its blocks are classified in the same cycle as
it moves into the decode stage. The decode stage tracks the open frame and
fills the output registers. A word accepted at edge n leaves at edge n + 2
when the FIFO is empty. ``in_ready`` is low during reset and in the first
cycle after it, and falls only when the FIFO holds two words, which happens
only after a word was split.

The descrambler is ``mtsu_descrambler``. It keeps the last 58 payload bits
of the aggregate stream and computes out[j] = in[j] ^ in[j - 39] ^ in[j - 58]
over the 256 payload bits of a word in wire order (bit 0 of block 0 first).
Marker words do not advance it. Reset and abort clear its history, so block
0 of the first non-marker word after either is ignored. It opens and closes
nothing and is not counted as an error.

Blocks are classified as given in the following table.

================================== ========== ================================= =====================
Block                              Class      Inside a frame                    Outside a frame
================================== ========== ================================= =====================
Header 10                          data       ``dv`` set, eight bytes           ``blk_err``
Header 00 or 11                    error      Frame ends, ``eof_err``           ``blk_err``
0x1E, every code 0x00 or 0x06      idle       Frame ends, ``eof_err``           none
0x1E, any other code               error      Frame ends, ``eof_err``           ``blk_err``
0x4B                               idle       Frame ends, ``eof_err``           none
0x78                               start      Frame ends, ``eof_err``, new      New frame opens
                                              frame opens
0x87 to 0xFF terminate types       terminate  Frame ends with 0 to 7 bytes      ``blk_err``
Any other type                     error      Frame ends, ``eof_err``           ``blk_err``
================================== ========== ================================= =====================

The preamble and SFD in the start block and the control characters that
follow the data in a terminate block are not checked.

A word leaves as one output word when it holds at most one end and one
start and the end comes first. Otherwise the decode stage splits it into
parts, one per cycle, and holds the FIFO for each extra cycle. A part that
begins at block p ends just before the first block after p that ends a
frame opened by a start inside the same part. Four blocks need at most four
parts (four starts in a row), and ordinary traffic of at least 64-byte
frames never needs a split. Every part is an output word with the same
``data``, and ``dv``, ``eof`` and ``sof`` refer only to its own blocks.

The output word holds the fields given in the following table.

=============== =======================================================================
Field           Content
=============== =======================================================================
``data[i]``     Descrambled payload of block i. For a terminate block the payload is
                shifted down one byte, so frame byte 0 of that block is bits 7:0 and
                bits 63:56 are zero
``dv[i]``       Block i is a data block of the frame open at that block
``eof``         The open frame ends at block ``eof_blk``, with ``eof_bytes`` bytes in
                ``data[eof_blk]`` and ``dv[eof_blk]`` low
``eof_err``     The frame ended by anything other than a terminate block
``eof_perr``    A block of the frame had ``perr``, from its start block up to and
                including the block that ended it
``eof_cancel``  The frame ended before its first data byte, whatever ``eof_err`` is
``sof``         Frame ``sof_num`` opens at start block ``sof_blk``
=============== =======================================================================

A start inside a frame is both the end block of the old frame and the start
block of the new one, so its ``perr`` counts for both. Each ``sof`` comes
with ``start_valid`` in the same cycle. The start record gives the start
number, the PCS lane 4 x ``word`` + ``sof_blk``, and the ``phys``, ``tag``
and ``depth`` of the start block. Its ``fault`` is that block's ``perr``.
Start numbers are 16 bits, begin at 0 after reset and wrap. ``cancel``
pulses with every ``eof_cancel``. ``blk_err`` pulses once for each output
word that has one or more of the stray blocks in the table, so it counts
words rather than blocks.

A marker word goes to ``mrk`` under ``mrk_valid`` with its word index and
the ``perr``, ``phys``, ``depth`` and ``tag`` of each block, and produces no
output word. It never touches the open frame.

A ``fault`` pulse or a falling ``aligned`` aborts the stream. The FIFO and
the decode stage are flushed, so accepted words that have not been decoded
are discarded. If a frame is open it ends with an output word that carries
only an ``eof`` at block 0 with no bytes, ``eof_err`` set, ``eof_cancel``
when no data byte had been delivered, and ``eof_perr`` as collected so far.
Start numbers continue across an abort.
