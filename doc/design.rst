=======================================
Melfi-TSU Microarchitecture
=======================================

1. Structure
============

The block is one instance of ``mtsu_top``. It holds the register block, the
time-of-day counter and one ``mtsu_port`` per receive port. A port holds four
lane front ends, four marker lock engines, four lane-time trackers, the deskew
unit, the decoder, the stamp calculator and the frame output. All types,
widths and constants are declared in ``mtsu_pkg``, and the build is set by
the one configuration struct ``mtsu_pkg::cfg_t``.

The following table lists the build parameters.

============== ================ ======== ==========================================
Field          Range            Default  Meaning
============== ================ ======== ==========================================
ports          1 to 4           2        Ports instantiated
deskew_depth   16 to 128        64       Skew between PCS lanes absorbed, in blocks
frame_words    256 to 1024      512      256-bit words of frame storage per port
desc_depth     64 to 256        256      Frames held per port
============== ================ ======== ==========================================

The core clock ``clk`` runs every unit except the lane side of the lane front
end, which runs on its lane's recovered clock. The core reset is released
through ``mtsu_rst_sync`` in ``mtsu_top``, and every unit below sees the
synchronized reset.

2. Conventions
==============

2.1 Bit and byte order
----------------------

Bit 0 of ``lane_data`` is the first bit on the wire. A 66-bit block
(``block_t``) is held in wire order from bit 0, so ``hdr[0]`` is the first
sync-header bit and ``payload[0]`` the first payload bit. A data block has
``hdr = 2'b10`` and a control block ``hdr = 2'b01``. Payload byte n occupies
``payload[8n+7:8n]``, so the block type of a control block is
``payload[7:0]``. Frame bytes keep this order through the decoder and the
frame output, where byte 0 of a frame is ``tdata[7:0]`` of its first beat.

2.2 Lane cycles and tags
------------------------

Each lane front end counts lane clock edges in a 16-bit counter. The word
sampled on ``lane_data`` at the edge that sets the counter to c is lane word c.
A block's tag holds the lane word c that contains its first sync-header bit
and the index of that bit in the word (0 to 63). The wire time of bit j of
lane word c is the instant of that lane clock edge plus j unit intervals,
where a unit interval is the lane clock period divided by 64.

The counter is exported in Gray code from a register in the lane domain. Its
value changes once per lane edge, immediately after the edge that captures
the word of the same number.

2.3 Time units
--------------

The time base ``tb`` and every internal time value are nanoseconds with 16
fraction bits. The rate word is nanoseconds per core cycle with 40 fraction
bits, and the unit interval estimate ``ui`` is nanoseconds with 40 fraction
bits. The nominal values are ``RATE_NOMINAL`` and ``UI_NOMINAL``.

The time-of-day bus ``tod`` carries a coherent set of time base, seconds,
nanoseconds, fraction and epoch. The value visible in the cycle after core
edge n is the time at edge n, written E(n) and ToD(n).

3. Unit interfaces
==================

Every valid signal below is a one-cycle qualifier of the struct beside it.
Interfaces without a ready signal have no backpressure, and the receiver must
take one transfer in every cycle.

3.1 Lane front end to marker lock
---------------------------------

``mtsu_lane_rx`` delivers ``blk_valid`` and ``blk`` (``lane_blk_t``) in the
core domain, at most one block per core cycle, and only blocks of slots that
were in block lock when the block was formed. ``blk_lock`` gives each slot's
block lock, synchronized to the core clock. ``hdr_err`` gives each slot's
sync-header error count, which is kept in Gray code in the lane domain and
converted back to binary after synchronization. ``lane_gray`` is the Gray
lane cycle count for the tracker. Lane settings (``lane_cfg``) cross to the
lane domain by a request and acknowledge handshake and take effect at a
block boundary.

3.2 Marker lock to deskew
-------------------------

``mtsu_marker_lock`` forwards every block it receives, in order, with a fixed
latency, as ``out_blk`` (``ml_blk_t``). For a slot in marker lock, ``marker``
marks the block at the slot's expected marker position when it is a control
block or has an invalid header, whatever its content, and a content mismatch
there is counted on ``mismatch``. A data block at that position, or the
slot's own marker anywhere else, is a slip and drops the slot's lock at once. For a slot out of
marker lock, ``marker`` marks a control block whose M0 to M2 match a table
entry and whose M4 to M6 are their complement. ``map`` gives each slot's
marker lock and lane number, and ``held`` the lanes held by this engine's
locked slots. ``marker_seen`` pulses when a locked slot passes its marker.
``mtsu_marker_round`` opens ``round_open`` at the first ``marker_seen`` of a
round and holds it for (deskew depth + 3) x 8 core cycles, which bounds the
fast relock of section 4.2.

The marker interval (``marker_cfg.interval``) is the number of blocks per PCS
lane from one marker to the next, so ``interval - 1`` blocks lie between two
markers. It must be at least 256 and more than twice the deskew depth plus 8.

3.3 Deskew to decoder
---------------------

``mtsu_deskew`` delivers ``out_word`` (``dsk_word_t``) under ``out_valid`` and
``out_ready``. A round is five words in lane order, and block i of word w is
PCS lane 4w + i. ``marker`` is set on all five words of a marker round. Each
block carries its physical lane ``phys``, the occupancy ``depth`` of its ring
when it was read (this block included), and ``perr`` when its parity check
failed. ``aligned`` is high while the reader is aligned, ``fault`` pulses on
a port fault, and ``skew`` gives each PCS lane's ring depth in the last
marker round less the shallowest ring's depth.

3.4 Decoder to stamp calculator and frame output
------------------------------------------------

``mtsu_pcs_decode`` accepts a word when ``in_valid`` and ``in_ready`` are
both high. It removes marker rounds and passes each of their five words to
the stamp calculator as ``mrk`` (``mrk_word_t``). For every start block it
passes ``start`` (``start_rec_t``) with the start number, the PCS lane, the
physical lane, the tag, the depth and a fault flag that is set when the start
block had a parity error. Start numbers count up by one from zero after
reset.

Frame data leave as ``out`` (``dec_word_t``). ``data[i]`` is the descrambled
payload of block i, and ``dv[i]`` marks a block that holds eight bytes of the
frame that is open at that block. ``eof`` ends the open frame at block
``eof_blk`` with ``eof_bytes`` data bytes in that block (the low bytes of
``data[eof_blk]``, with ``dv[eof_blk]`` low). ``eof_err`` marks a frame ended
by an error block, a decode error or a port fault, ``eof_perr`` a frame that
any parity error touched, and ``eof_cancel`` a frame that ended before its
first data byte. ``sof`` opens frame ``sof_num`` at its start block
``sof_blk``, whose data begin at the next block. A word carries at most one
``eof`` and one ``sof``, and when it carries both the ``eof`` comes first.
The decoder holds ``in_ready`` low for a cycle to split a word that would
need more.

3.5 Trackers to stamp calculator
--------------------------------

``mtsu_lane_tracker`` publishes ``trk`` (``trk_t``) every cycle. ``c_last`` is
the last lane cycle count sampled, ``t_last`` the estimated time base at the
lane edge that set that count, and ``ui`` the estimated unit interval. The
three fields belong to one estimate. ``acquired`` and ``degraded`` give the
tracker status. ``reacq`` pulses when acquisition restarts, and
``gray_jump`` when a sample moved by more than one code step.

3.6 Stamp calculator to frame output
------------------------------------

``mtsu_stamp`` delivers one ``stamp`` (``stamp_t``) per start record, in
start order, within 64 core cycles of the start record. The frame output
holds stamps until it pairs them with frames by start number, and discards
the stamp of a cancelled or dropped frame. ``zstep_req`` pulses for one cycle
when new port latency or asymmetry values are pending. The stamp calculator
applies them at the first epoch change that it sees after the pulse.

3.7 Time of day
---------------

``mtsu_tod`` publishes ``tod`` and the applied rate word ``rate`` every
cycle. A ``step_valid`` pulse from the register block or a ``zstep_req``
pulse from any port applies one step and advances the epoch by one. Pulses
that arrive in one cycle share one step.

3.8 Register block
------------------

``mtsu_regs`` drives the configuration structs and the step request, and
takes the time-of-day bus, each port's status (``port_stat_t``) and each
port's event pulses (``port_evt_t``), which it counts. Lane settings are
driven in the core domain and crossed by the lane front end.
