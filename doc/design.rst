=======================================
Melfi-TSU Microarchitecture
=======================================

1. Structure
============

The block is one instance of ``mtsu_top``. It holds the register block, the
time-of-day counter, the rate history and one ``mtsu_port`` per receive
port. A port holds four
lane front ends, four marker lock engines, four lane-time trackers, the deskew
unit, the RS-FEC decoder, the descrambler and decoder, the stamp calculator
and the frame output. All types,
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
fec            0 or 1           1        RS-FEC receive hardware in every port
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

The marker interval (``interval``, section 3.13) is the number of blocks per PCS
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
``eof`` and one ``sof``, and when it carries both the ``eof`` comes first or
lies on the start block itself (a start inside a frame).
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

3.9 Reference capture to servo
------------------------------

``mtsu_ref_capture`` offers one sample channel per source, each a
valid and ready pair with a ``ref_sample_t`` (signed offset, ns with 16
fraction bits, and the time base of the sample). A sample is held until the
servo takes it. A new PPS sample never meets a waiting one at the reference
periods allowed, and a new mailbox sample replaces a waiting one and pulses
``evt.mbx_overwrite``. The servo raises both ready signals whenever its
datapath is idle, takes every sample and discards those of the source it
has not selected. The following table lists the ports of the unit.

=================== ========= =====================================================
Port                Direction Meaning
=================== ========= =====================================================
``pps_in``          in        PPS input, asynchronous
``pps_code_in``     in        Time-to-digital code of the last PPS rising edge
``ref_cfg``         in        ``ref_cfg_t`` from the register block
``period``          in        Reference period in ns (``tod_cfg.period``)
``cal_start``       in        One-cycle pulse, REF_CTRL.CAL_START written with one
``cal_abort``       in        One-cycle pulse, REF_CTRL.CAL_ABORT written with one
``mbx``             in        ``mbx_req_t``, commit pulse with offset and number
``tod``             in        Time-of-day bus
``rate_tb``         in        R(n) with the timing of ``tod`` (section 3.11)
``pps_smp_valid``   out       PPS sample waiting
``pps_smp``         out       PPS sample
``pps_smp_ready``   in        Servo takes the PPS sample
``mbx_smp_valid``   out       Mailbox sample waiting
``mbx_smp``         out       Mailbox sample
``mbx_smp_ready``   in        Servo takes the mailbox sample
``stat``            out       ``ref_stat_t``: anchor, calibration state, last offset
``evt``             out       ``ref_evt_t``: one-cycle event pulses for counters
=================== ========= =====================================================

3.10 Servo to time of day and registers
---------------------------------------

``mtsu_servo`` drives a rate word, which the register block passes to the
time-of-day counter in place of the RATE register while SERVO_CTRL.EN is
set. It requests a step with ``step_req``, held with a constant ``step``
until the register block answers with a one-cycle ``step_ack`` in the cycle
in which it issues the step. The register block issues a servo step only
while STEP_CTRL.BUSY is clear and no software step issues in the same cycle.
It pulses ``sw_step`` when it issues a software step, and the servo then
drops any waiting request and restarts. ``evt.update`` is high for one cycle
per used sample, with ``evt.kind`` giving the decision and ``stat`` already
holding its result. The following table lists the ports of the unit.

=================== ========= =====================================================
Port                Direction Meaning
=================== ========= =====================================================
``cfg``             in        ``servo_cfg_t`` from the register block
``nominal``         in        Nominal rate word (``tod_cfg.nominal``)
``rate_limit``      in        Rate limit (``tod_cfg.rate_limit``)
``tod``             in        Time-of-day bus, for the time base
``pps_smp_*``       in/out    PPS sample channel, as above
``mbx_smp_*``       in/out    Mailbox sample channel, as above
``sw_step``         in        One-cycle pulse, a software step was issued
``step_req``        out       Servo step waiting
``step``            out       Step size (whole nanoseconds, seconds 0 to 2)
``step_ack``        in        One-cycle pulse, the servo step was issued
``rate``            out       Nominal plus the clamped adjustment
``stat``            out       ``servo_stat_t``: state, run counts, last offset, F, F + P
``evt``             out       ``servo_evt_t``: update and its kind, events
=================== ========= =====================================================

3.11 Rate history to ports and reference capture
------------------------------------------------

``mtsu_rate_hist`` keeps the nominal time N and the recent changes of the
applied rate, from which the stamp calculator and the reference capture map
an instant to the time base with the rate of the interval that holds it. N
starts at zero after the core reset and advances by ``RATE_NOMINAL`` on
every core edge. It is never stepped and never follows the rate, so a span
of N is a count of core cycles times the nominal period. The trackers fit
lane edges to N in place of the time base, and every duration that the
stamp calculator forms from their estimates (deskew offsets, the position
term, bit offsets) is therefore a count of cycles.

``nom`` carries N with the timing of ``tod``. The value visible in the
cycle in which ``tod`` shows the time at edge n is N(n), so a tracker that
samples both in one cycle pairs N(n) with E(n). ``rate_tb`` carries R(n),
the advance from edge n to edge n + 1, with the same timing. ``hist`` (``rate_hist_t``)
is a coherent set for one edge n, published a fixed number of cycles after
``tod`` showed that edge. The following table lists the unit's ports.

=============== ========= ====================================================
Port            Direction Meaning
=============== ========= ====================================================
``tod``         in        Time-of-day bus
``rate``        in        Applied rate word from the time-of-day counter
``nom``         out       Nominal time N, 48 integer and 16 fraction bits
``rate_tb``     out       R(n) in the cycle in which ``tod`` shows edge n
``hist``        out       History set (``rate_hist_t``)
=============== ========= ====================================================

The following table lists the fields of ``hist``, where a
change lies at edge b when R(b − 1) differs from R(b), and ρ(R) is R over
``RATE_NOMINAL`` with ``RHO_FRAC_W`` fraction bits, truncated or one unit
above it (section 4.15).

========================== ==========================================================
Field                      Value for edge n
========================== ==========================================================
``tod``                    Time of day, time base E(n) and epoch at edge n
``rate``                   R(n), the advance from edge n to edge n + 1
``nom``                    N(n), low ``OFS_W`` bits
``rho``                    ρ(R(n − 1)), the rate of the interval that ends at edge n
``seg[i]``                 Change i, newest first (i = 0 to ``RATE_SEGS`` − 1), at
                           edge b ≤ n: ``nom`` = N(b), ``tb`` = E(b) (low ``OFS_W``
                           bits) and ``rho`` = ρ(R(b − 1))
``seg[i].valid``           Change i exists and N(n) − N(b) < 2^(``AGE_WIN_W`` + 16)
``horizon``                N(b) of the newest change that is not held in ``seg``
``horizon_valid``          That change exists and lies within the window as above
========================== ==========================================================

For an instant X on the N scale with 0 ≤ N(n) − X < 2^(``AGE_WIN_W`` + 16),
the time base is E(X) = E(b) − (N(b) − X) × ρ_b, where b is the oldest held
change with N(b) > X, or E(n) − (N(n) − X) × ``rho`` when no held change
lies after X. When ``horizon_valid`` is set and the horizon lies after X, a
change that the history no longer holds lies between X and edge n, and the
instant cannot be mapped.

3.12 RS-FEC path
----------------

In RS-FEC mode the port's units exchange the following, with the types of
``mtsu_pkg``. Each unit takes ``fec_mode`` and ``restart`` of section 3.13,
and a change of ``fec_mode`` is a port restart (interface specification,
section 10.1).

======================== ================================= ==================================================
From and to              Signals                           Meaning
======================== ================================= ==================================================
Lane front end to        ``blk_valid``, ``blk``            One 66-bit chunk per transfer in ``blk.blk``, wire
marker lock              (``lane_blk_t``)                  bit 0 in vector bit 0, with its tag. ``slot`` is 0.
                                                           The first chunk after a lock is lane bit 0 of a
                                                           marker codeword. ``blk_lock[0]`` is the FEC lane
                                                           lock and the other slots read 0.
Port to lane front end   ``fec_mode``, ``restart``,        Mode, the port restart, and a one-cycle pulse that
                         ``fec_restart``                   drops the lock and starts the search again. All
                                                           three cross inside the front end.
Lane front end to port   ``fec_mode_seen``                 The mode that the lane has applied, in the core
                                                           domain.
Marker lock to deskew    ``out_blk`` (``ml_blk_t``),       Slot 0 only. ``marker`` flags the marker chunk,
                         ``map``                           ``map.lane[0]`` holds the FEC lane (0 to 3).
                                                           ``drop`` pulses when marker lock of the lane drops.
Deskew to RS-FEC decoder ``row_valid``, ``row``            One row per transfer and no backpressure. Row r of
                         (``fec_row_t``)                   a codeword holds chunk r of every FEC lane in FEC
                                                           lane order, with its tag, physical lane, ring depth
                                                           in chunks and parity mark. ``am`` marks the 20 rows
                                                           of a marker codeword. Rows of one codeword arrive
                                                           in order 0 to 19, one per cycle at most, and a
                                                           codeword may pause between rows.
RS-FEC decoder to        ``out_valid``, ``out_ready``,     One transcoded block per transfer, in stream order.
descrambler and decoder  ``out`` (``fec_word_t``),         ``idx`` is its slot j, ``err`` makes it decode as
                         ``mrk_valid``, ``mrk``            four error blocks, ``bad`` makes starts in it
                         (``fec_mrk_t``)                   invalid, and ``tag``, ``phys`` and ``depth`` are
                                                           the first chunk of its codeword on FEC lane 0.
                                                           ``am`` and ``mrk_valid`` are set with slot 5 of a
                                                           marker codeword, and ``mrk`` then holds its four
                                                           marker chunks. The decoder holds at least four
                                                           codewords, so ``out_ready`` may fall for short
                                                           spans without loss.
RS-FEC decoder to port   ``evt`` (``fec_evt_t``),          One ``done`` pulse per codeword with its result
                         ``restart``                       and the corrected symbols per FEC lane.
                                                           ``restart`` pulses on the third uncorrectable
                                                           codeword in a row while BYPASS_IND is clear.
Descrambler and decoder  ``start`` (``start_rec_t``),      In RS-FEC mode ``lane`` is 0 and ``phys``,
to stamp calculator      ``mrk`` (``mrk_word_t``)          ``tag`` and ``depth`` are the codeword's first
                                                           chunk on FEC lane 0, ``pos`` is the start's codeword
                                                           bit p and ``fault`` is the word's ``bad``. In PCS
                                                           mode ``pos`` is 66 times the PCS lane. A marker
                                                           codeword gives one ``mrk`` with ``word`` 0 and block
                                                           i holding FEC lane i.
======================== ================================= ==================================================

Inside ``mtsu_fec_dec`` the syndrome unit passes ``fec_synd_t`` to the key
equation solver, which passes ``fec_key_t`` (the locator Λ and evaluator Ω,
``fail`` when the degree of Λ exceeds 7) to the search, one per codeword in
order. The search passes up to seven ``fec_fix_t`` corrections per codeword,
with the symbol position in transmission order, to the codeword buffer
before the codeword's first row leaves it.

3.13 Mode, interval and restart
-------------------------------

``mtsu_port`` registers the port's mode and marker interval once, and every
unit of the port takes these two registers and one restart pulse. No unit
reads FEC_CTRL.ENABLE or MARKER_INTERVAL itself or keeps a detector of its
own. The three signals are given in the following table.

=============== ======= ===================================================
Signal          Reset   Value
=============== ======= ===================================================
``fec_mode``    0       FEC_CTRL.ENABLE, held low in a build with
                        ``cfg.fec`` zero
``interval``    16384   MARKER_INTERVAL, with bits 1:0 cleared while
                        FEC_CTRL.ENABLE is set
``restart``     0       High for one cycle, the first in which
                        ``fec_mode`` or ``interval`` shows a new value
=============== ======= ===================================================

The reset value of ``interval`` is that of MARKER_INTERVAL, so leaving reset
does not restart the port. A write of MARKER_INTERVAL that rounds to the same
``interval`` in RS-FEC mode leaves ``restart`` low. FEC_STATUS.INTERVAL_ROUNDED
is registered with ``fec_mode`` and is set while the port is in RS-FEC mode
and MARKER_INTERVAL bits 1:0 are not zero.

A unit that registers ``fec_mode`` for timing registers ``restart`` with it or
acts on ``restart`` at the edge where its copy changes, and asserts that its
copy equals the port's register one cycle earlier. The following table gives
what each unit does on ``restart``. The latency is counted in core clock edges
from the end of the restart cycle to the first cycle that shows the effect.

==================== ======== ==================================================
Unit                 Latency  Effect of ``restart``
==================== ======== ==================================================
``mtsu_lane_rx``     up to 28 In RS-FEC mode the FEC lane lock drops and the
                              search starts again once the handshake has
                              applied the new mode, within 15 cycles unless a
                              handshake was in flight
``mtsu_marker_lock`` 1        Every slot of every engine leaves marker lock, and
                              no ``drop`` pulses
``mtsu_deskew``      2        ``aligned`` falls without a fault, and the window,
                              the readers, ``skew`` and the chunk rings are
                              cleared
``mtsu_fec_dec``     1        The codewords in flight are dropped (``clear``)
``mtsu_pcs_decode``  2        The open frame ends with ``eof_err`` or is
                              cancelled and the stream is flushed. Neither
                              input is ready in the cycle before.
``mtsu_stamp``       2        The offset set is cleared, so later stamps are
                              invalid until a complete set is measured
==================== ======== ==================================================

Every lane front end applies the new mode over its settings handshake, and
reports the mode it has applied on ``fec_mode_seen`` in the core domain. A
handshake takes at most 8 lane cycles and 3 core cycles (14 core cycles from
the request), and a restart may have to wait for one handshake in flight, so
``mtsu_port`` asserts that ``fec_mode_seen`` of every lane equals
``fec_mode`` from 32 core cycles after a restart, a core reset or the end of
that lane's reset until the next restart, while the lane clock runs.

4. Units
========

4.1 Lane front end
------------------

``mtsu_lane_rx`` takes one SerDes receive lane, separates the five PCS lanes
that are bit-interleaved on it, finds the 66-bit block boundaries of each and
delivers the blocks of locked slots to the core clock domain. Every block
carries a tag that gives the lane word and bit at which its first sync-header
bit arrived. The unit is split into ``mtsu_lane_demux`` (word window and bit
demultiplexer), ``mtsu_lane_gearbox`` (gearbox, block lock, tags and error
counters) and the crossing logic in ``mtsu_lane_rx`` itself. In RS-FEC mode
``mtsu_lane_fec_search`` (marker search) and ``mtsu_lane_fec_gearbox`` (FEC
lane lock and chunk gearbox) take the place of the demultiplexer and the
block gearbox (section 4.1.8). Everything up to the dual-clock FIFO runs on
``lane_clk``.

The following table lists the ports.

=================== ====== ============== ==================================================
Port                Dir    Clock          Description
=================== ====== ============== ==================================================
``lane_clk``        in     lane           Recovered lane clock (402.83 MHz)
``lane_rst_n``      in     async          Lane reset, active low
``lane_valid``      in     lane           CDR lock, a level
``lane_data``       in     lane           64 bits per cycle, bit 0 first on the wire
``lane_gray``       out    lane           Lane cycle count in Gray code, registered
``clk``             in     core           Core clock (575 MHz)
``rst_n``           in     core           Synchronized core reset, active low
``lane_cfg``        in     core           Block lock settings (``lane_cfg_t``)
``fec_mode``        in     core           RS-FEC mode, a level (applied FEC_CTRL.ENABLE)
``restart``         in     core           Port restart, a one-cycle pulse
``fec_marker``      in     core           M0 to M2 of marker table entries 0 to 3
``fec_restart``     in     core           One-cycle pulse, starts the FEC lane search again
``fec_mode_seen``   out    core           Mode that the lane side has applied
``blk_valid``       out    core           Qualifies ``blk`` for one cycle
``blk``             out    core           Slot, tag and block (``lane_blk_t``)
``blk_lock``        out    core           Block lock of each slot
``hdr_err``         out    core           Sync-header errors of each slot, binary
=================== ====== ============== ==================================================

The parameter ``CFG`` is the build struct. With ``CFG.fec`` zero the RS-FEC
logic is not built and ``fec_mode`` is ignored.

4.1.1 Word capture and cycle counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lane_data`` and ``lane_valid`` are registered at every lane edge, and the
16-bit cycle counter advances at the same edge. The word registered at the
edge that sets the counter to c is lane word c. ``lane_gray`` is a register
loaded with the Gray code of the new count at that edge, so it changes by
exactly one bit per lane edge and the tracker can sample it in the core
domain. The counter wraps from 65535 to 0 and runs whatever the state of
``lane_valid``. A lane reset clears it, and the first word after the reset is
released is lane word 1.

4.1.2 Bit demultiplexer
~~~~~~~~~~~~~~~~~~~~~~~

The demultiplexer collects a free-running window of five lane words. The
window's serial bit i is bit j of its w-th word, with i = 64w + j, and it is
placed in slot (i mod 5) as slot bit (i div 5), so each slot receives exactly
64 bits per window. The mapping is fixed wiring. At the end of a window the
five slot words are loaded into a slot buffer that the gearbox reads one slot
per lane cycle, slot 0 first, while the next window is collected. A window is
valid only when ``lane_valid`` was high for all five of its words. The first
window after a lane reset holds the word registered during the reset and is
always discarded. Which PCS
lane a slot carries depends on the phase of the window against the
interleaving and is left to marker lock. It stays fixed until the next lane
reset or loss of ``lane_valid``.

4.1.3 Gearbox and block lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One gearbox serves the five slots in turn. The state of each slot is held in
a five-entry ring of registers that rotates every lane cycle, so the gearbox
always works on the head entry and writes the result to the tail. A slot
state holds up to 65 residue bits, the position at which the next slot word
lands, the lock flag and the lock counters. The slot word is shifted onto the
residue in one stage, and when at least 66 bits are present the first 66 form
a block. At most one block is formed per lane cycle, which gives 32 blocks
from 33 slot words per slot.

Block lock applies these rules to each block that a slot forms. A header is
valid when its two bits differ (``01`` or ``10``).

============================== ===============================================
Slot state and header          Action
============================== ===============================================
Unlocked, valid header         Count it. At ``lock_good`` consecutive valid
                               headers the slot locks and its window starts.
Unlocked, invalid header       Clear the count and slip by one bit.
Locked, any header             Count it in the window of ``lock_window``
                               headers. Invalid headers are also counted
                               toward ``lock_bad`` and in ``hdr_err``.
Locked, ``lock_bad`` reached   Unlock and slip by one bit.
Locked, window complete        Clear both window counts.
============================== ===============================================

A block is passed on when its slot was locked before its header was checked.
The block that completes the lock is therefore not passed, and the block
whose header drops lock is. A slip drops the bit that follows the rejected
block's 66 bits. Each window that is not valid clears the state of every
slot, so all slots lose lock within one window of ``lane_valid`` falling, and
blocks are never built from words captured with ``lane_valid`` low.

The sync-header error count of each slot is a 16-bit binary counter with a
Gray copy in the lane domain. It counts since the last lane reset and wraps
at 65536.

The settings must satisfy 1 <= ``lock_bad`` <= ``lock_window``, and the reset
values are 64, 16 and 64 (``LANE_CFG_DEFAULT``). A burst of bad headers is
certain to drop lock only from 2 x ``lock_bad`` - 1 headers, because a window
boundary can fall inside it.

4.1.4 Tags
~~~~~~~~~~

The first sync-header bit of a block always lies in the residue, so it
belongs to an earlier window than the slot word just added. Let k be its
slot bit within that window, s the slot and c0 the lane word that opened that
window. The tag is

* ``tag.cycle`` = (c0 + ((5k + s) >> 6)) mod 65536
* ``tag.bit_ofs`` = (5k + s) mod 64

The residue reaches two windows back only when it holds 65 bits, and then k
is 63. The demultiplexer keeps the opening word numbers of the last two
windows for this purpose. The sum 5k + s is formed with a shift and two adds
in a second lane stage, and the block is registered in a third before it is
written to the FIFO.

4.1.5 Crossing to the core clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Passed blocks are written with their slot and tag into an eight-entry
``mtsu_cdc_fifo``, which the core side empties at one block per core cycle.
A lane delivers at most 0.97 blocks per lane cycle and the core clock is
faster, so the FIFO never fills. An assertion checks this. The FIFO output is
registered before ``blk_valid`` and ``blk``.

``blk_lock`` passes through one ``mtsu_sync`` per slot. The Gray error counts
pass through ``mtsu_sync`` and are converted to binary in a registered stage,
so ``hdr_err`` follows the lane count by about three core cycles.

``lane_cfg`` crosses by a toggle handshake. The core side copies
``lane_cfg`` into a holding register and toggles its request whenever the
previous request has been acknowledged and the input differs from the held
value, on every port restart, and once after every reset. The holding
register is not written while a request is in flight. The lane side
synchronizes the request, samples the held value and applies the new
settings at the end of the current window, and it acknowledges at the edge
that applies them. The window end is a header boundary for every slot, so
each slot sees the change between two header checks. A change applies within
about ten lane cycles.

A port restart (``restart``) is sent with a restart flag in the same request
as the settings of its cycle, so the lane sees the restart and the setting
that caused it at one edge. A restart that arrives while a request is in
flight is held until that request is acknowledged, and it then goes out with
the settings of that later cycle. Restarts close together can therefore be
merged into one, but the lane always ends on the last setting. At the edge
that applies a request with the flag set, the lane drops its FEC lane lock
and searches again, also when the mode did not change. Block lock is kept in
PCS mode, because it does not depend on the marker interval. The front end
keeps no copy of the previous mode to detect a change, because the port
sends a restart with every change.

Every FIFO entry carries a restart epoch bit, which the lane side toggles at
the edge that applies a restart and the core side toggles when it sends one.
The core side discards entries of the other epoch, and every entry from the
restart pulse until the restart has been sent, so no block or chunk formed
before the lane applied a restart is delivered after the pulse. In PCS mode
the lanes' blocks then resume in lock, after a gap of about one handshake.

``fec_mode_seen`` is loaded from the holding register when an acknowledge
has returned, so it shows the mode that the lane side has applied. Both
resets clear it until the resent settings are acknowledged.

The following table gives the restart timing. Times are counted from the
core edge that ends the cycle in which ``restart`` is high.

==================================== ===========================================
Event                                Time
==================================== ===========================================
Lane applies the restart, no         3 to 8 lane cycles (2 to 3 in the
request in flight                    synchronizer, 1 to accept, up to 4 to the
                                     window end)
Lane applies the restart, a request  Up to 16 lane cycles and 3 core cycles,
in flight                            because that request is acknowledged first
``blk_valid``                        Low from that core edge until an entry of
                                     the new epoch arrives
``fec_mode_seen`` follows            At the third core edge after the lane edge
                                     that applies the restart
==================================== ===========================================

With no request in flight ``fec_mode_seen`` therefore follows within 8 lane
cycles and 3 core cycles (25 ns), and in any case within 16 lane cycles and
6 core cycles (50 ns, or 29 core cycles).

4.1.6 Resets
~~~~~~~~~~~~

The unit has three reset trees, each released through ``mtsu_rst_sync``. The
lane side runs on ``lane_rst_n``. The FIFO, the settings handshake and the
core-side status synchronizers run on ``rst_n`` and ``lane_rst_n`` combined,
with one release in each clock, so both halves of every crossing are cleared
together. The following table gives the effect of each reset alone.

=================== ==================================== ======================================
Item                Lane reset                           Core reset
=================== ==================================== ======================================
Cycle counter       Cleared, restarts at lane word 1     Keeps running
Window and slots    Cleared, all slots unlocked          Keep running and stay locked
Error counts        Cleared                              Kept
Applied settings    Reset values until resent            Kept until resent
Blocks              None pass until relock               Discarded until released
``blk_valid``       Low                                  Low
``blk_lock``        Zero                                 Zero, then the lane state
``hdr_err``         Zero                                 Zero, then the lane counts
``fec_mode_seen``   Low until the resent mode applies    Low until the resent mode applies
=================== ==================================== ======================================

A restart that arrives while either reset holds the handshake is lost. The
settings resent after the reset take its place, and the resend alone carries
no restart flag, so a core reset with the mode kept leaves the FEC lane
locked.

``blk_valid`` is low in the first core cycle after either reset is released
and stays low for at least two more. After a core reset, the blocks of locked
slots resume within a few core cycles without a new lock, and the first block
delivered is a whole block with its own tag.

4.1.7 Timing
~~~~~~~~~~~~

After the slot buffer the gearbox has three register stages. The first
holds the gearbox shifter (a 64-bit word placed at one of 67 positions) and
the lock decision, which reads the header straight from the residue and runs
in parallel with the shifter. The second forms the tag, and the third drives
the FIFO. A slot state is read again only five cycles after it is written,
which leaves room to split the first stage should a later library need it.

The following table gives the synthesis estimate of one lane front end on
ASAP7 (RVT cells, slow corner), before layout, in the default build with
the RS-FEC logic. The search and the chunk gearbox were also synthesized
alone.

========================= ===================================================
Figure                    Value
========================= ===================================================
Cells                     20,092
Registers                 3,676
Area                      2,950 um^2
Marker search alone       8,770 cells
Chunk gearbox alone       1,702 cells
Worst lane-clock slack    +382 ps at 2.48 ns (chunk gearbox tag)
Worst core-clock slack    +39 ps at 1.74 ns (``fec_mode`` to the settings
                          holding register, with half a cycle of input delay)
========================= ===================================================

4.1.8 RS-FEC mode
~~~~~~~~~~~~~~~~~

In RS-FEC mode the lane carries one FEC lane, and the unit finds the marker
codeword instead of block boundaries. ``fec_mode`` and ``fec_marker`` cross
to the lane domain in the settings handshake of section 4.1.5. The mode is
applied at a window end like ``lane_cfg``, and the marker table is taken
when the lane side accepts the request. Every edge that applies RS-FEC mode
clears the block gearbox, which drops PCS lock at once on entry, and the
block gearbox is then held clear by marking its windows invalid. The chunk
gearbox is held clear in PCS mode. A mode change comes with a port restart,
which also clears the chunk gearbox (section 4.1.5).

``mtsu_lane_fec_search`` tests every bit position p (0 to 63) of lane word c
for the 48 fixed marker bits, using word c and the next word. The search has
two lane-clock stages, listed in the following table. Bit p + i of the
window is compared with bit i of a table entry.

===== =====================================================================
Stage Work
===== =====================================================================
1     At all 64 positions, compare bits p to p + 15 with M0 and M1 of
      entries 0 to 3, and keep a hit flag and the lowest matching entry
2     At every hit, compare bits p + 16 to p + 23 with M2 of that entry and
      bits p + 32 to p + 55 with the complement of bits p to p + 23, then
      encode the lowest confirmed position
===== =====================================================================

Every hit of a word is confirmed in parallel, so a false prefix hit never
hides a marker later in the same word. Random data gives about one false
prefix hit per 256 lane cycles. Because the entry is chosen at the prefix,
entries 0 to 3 must differ in M0 and M1, as the standard values do. A
position is searched only when both words were captured with ``lane_valid``
high.

Each marker bit is compared at all 64 positions at once, as the XOR of a
64-bit slice of the window with the bit of the entry, and the entry is kept
as two bit planes. The lowest confirmed position is found by a prefix OR
over the 64 flags, which isolates the lowest one, and a one-hot encode.

``mtsu_lane_fec_gearbox`` receives each word three lane cycles after it is
captured, together with the search result for that word. An unlocked lane locks on the
first confirmed position p of word c: the residue is loaded with bits p to
63 of word c and the tag of its first bit becomes cycle c and bit p. Each
later word is appended to the residue, and whenever it holds 66 bits the
first 66 leave as a chunk, chunk bit k in ``blk.blk`` bit k, with slot 0.
At most one chunk is formed per lane cycle, 32 from 33 words. Each chunk's
tag is the previous one advanced by 66 bits, which is the tag of section 2.2
for its first bit. The first chunk after a lock is the marker chunk, lane
bit 0 of a marker codeword. Chunks leave through the same FIFO as blocks.

The following table gives the events that end the FEC lane lock. The search
runs on in every case, so the lane locks again on the next marker that it
finds.

============================== ===============================================
Event                          Effect
============================== ===============================================
``lane_valid`` low             Lock dropped at the first word captured with
                               ``lane_valid`` low, before any chunk uses it
``restart`` pulse              Lock dropped at the edge that applies it, 3
                               lane cycles later or more (section 4.1.5)
``fec_restart`` pulse          Lock dropped about four lane cycles later
Change to PCS mode             Chunk gearbox held clear from the applying edge
Lane reset                     Everything cleared, mode and table resent
============================== ===============================================

``fec_restart`` crosses by a toggle handshake. The core side toggles a
request when the previous one has been acknowledged, and a pulse that
arrives while a request is in flight sets a pending flag that sends one more,
so every pulse is followed by a new search in the lane. A pulse has no
effect in PCS mode.

In RS-FEC mode ``blk_lock[0]`` is the FEC lane lock and the other bits are
zero, and ``hdr_err`` reads zero. The lane-side header counts keep their
values and are shown again in PCS mode. Every FIFO entry carries the mode in
which it was formed, and the core side discards entries of the other mode,
so blocks or chunks in flight at a mode change are never delivered, even
without the restart epoch of section 4.1.5. A core reset alone with
``fec_mode`` unchanged keeps the lock, as in PCS mode, and the chunks formed
during the reset are lost.

4.1.9 Verification
~~~~~~~~~~~~~~~~~~

``dv/unit/tb_lane_rx.sv`` drives the unit from its own transmit generator.
Five PCS lanes of random blocks start at random bit offsets and are
interleaved onto the lane from a random rotation phase. The lane clock runs
at a random offset within 100 ppm of nominal and a random phase against the
core clock. For every block sent the testbench records the lane word and bit
of its first header bit, taking the word number from ``lane_gray`` after the
capturing edge, and it checks every delivered block for content, slot
mapping, order and exact tag. A reference lock model follows the rules of
section 4.1.3 on the delivered stream and predicts each loss of lock and the
header error counts. After a loss it repeats the block search on the PCS
lane's own bits and predicts the first block passed after relock. The
sequence covers initial lock, single header errors, bursts that drop lock,
changes of every setting, ``lane_valid`` low, a long and a short lane reset
and two core resets in mid-traffic, the first core cycle after each reset
and a wrap of the cycle counter. It ends with a ``fec_restart`` pulse, which
must not disturb PCS mode, one port restart and a pair of them 1 to 8 core
cycles apart, after which every lane must deliver again with no relock and
no block out of sequence, and a change to RS-FEC mode and back, after which
every slot must lock again. Every mode change comes with a port restart, and
``fec_mode_seen`` must equal ``fec_mode`` within 40 core cycles of every
change and reset. The seed is chosen with ``+seed=N``.

``dv/unit/tb_lane_rx_fec.sv`` tests RS-FEC mode. Its generator builds an FEC
lane of 1,320-bit codewords of random bits, with the marker group (the 64
marker bits of PCS lanes x, x + 4 to x + 16) at the start of every interval
/ 4 codewords. Table entries 4 to 7 share M0 and M1 with entries 0 to 3, and
each codeword before a marker holds either M0 and M1 of an entry 20 bits
ahead of the marker or a whole marker of entries 4 to 7 58 bits ahead of
it, so false prefix hits fall in the marker's own word. Every chunk must
match the sent bits at the stream position given by its tag, follow the
previous chunk by 66 bits, and span only valid words. After every restart
the first chunk must be the first marker sent after it. The sequence covers
PCS mode on the FEC stream, the change to RS-FEC mode, 128 restarts that
place the next marker at each of the 64 bit offsets of a word (and at
random offsets) with random word phases, four losses of ``lane_valid`` for
5,200 lane cycles returning one to seven bits out of phase, a change to PCS
mode and back, two back-to-back ``fec_restart`` pulses, a lane reset and a
core reset. Forty more lane resets, in mid-traffic and on an idle lane, are
released with the next marker at bit 0 or 63 and at a random bit of each of
lane words 0 to 9, and the lock must pass over a marker in words 0 to 3,
since the resent mode applies at the end of the first window at the
earliest, and take one from word 9 on. The run ends with port restarts: four
with the mode kept, four pairs 1 to 8 core cycles apart with the mode kept,
four changes to PCS mode and straight back, and four changes to RS-FEC mode
and straight back. No chunk may be delivered from the core edge after a
restart pulse until the lane locks again on the first marker after it, the
lane must end in the mode of the last pulse, and ``fec_mode_seen`` is checked
as in ``tb_lane_rx``. The rows run at a random lane clock offset and at +100
and -100 ppm, with intervals of 64, 128 and 36 blocks.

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

A slot holds a lock flag, its lane number, a candidate lane with an early
flag, a count of blocks since its last marker, a flag that marks the next
block as the expected marker position, and a count of consecutive
mismatches. A block is a marker by content when it is a control block whose
M0 to M2 equal a table entry and whose M4 to M6 are their complement. The
BIP bytes are not checked. The lock rules are given in the following table, where the interval
is the port's ``interval`` and a block at the expected position is the
interval-th block after the previous marker of that slot.

============================================== =================================================
Event                                          Action
============================================== =================================================
Unlocked slot, marker by content               Candidate for that lane, count restarts
Candidate lane again at the expected position  Lock on that lane
Marker by content with ``round_open`` high     Lock at once (fast relock) if the lane is not
                                               in ``port_held``
Marker by content with ``round_open`` low      Candidate as above, early if the lane is not in
                                               ``port_held``
Early candidate and ``round_open`` high        Lock on the candidate lane (early relock) if it
                                               is not in ``port_held``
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
``restart``                                    Every slot cleared at the next edge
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
as a candidate that is never early and does not relock on it even with
``round_open`` high, so the lock drop is always seen. A slot that slipped later relocks on its
displaced marker by the usual rules.

An unlocked slot marks a block by content. ``map`` and ``held`` come from the
slot registers and change at the same edge as the ``out_blk`` of the block
that caused the change. ``held`` is the OR of the one-hot lane numbers of the
locked slots. A restart clears every lock in both modes, because the expected
positions were counted against the old interval or mode. The engine keeps
its own register of ``fec_mode`` and takes ``restart`` and ``interval``
straight from the port's registers. The restart therefore falls in the last
cycle of the old mode in the engine, and the slots clear at the edge where its
mode register and the expected position change.

``mtsu_marker_round`` raises ``round_open`` at the edge after the first
``marker_seen`` of any engine of the port while it is low, and holds it for
(``CFG.deskew_depth`` + 3) x 8 core cycles. Further ``marker_seen`` pulses
inside the window do not extend it. A marker that finds the window open
has a locked lane's marker of the same round at most the window ahead of
it. A marker that finds it closed may instead lead every locked lane, as a
lane carrying the least skewed PCS lanes does when it returns from a fault.
Its slot keeps the candidate as early for ``CFG.deskew_depth`` + 3 blocks
and locks when ``round_open`` rises within them, so a returning lane locks
on its first marker whether it leads or trails the round. Without the early
lock, a lane whose first marker after block lock leads the others waits one
more marker interval, which at a deskew depth of 128 takes the lane fault
recovery past two intervals. The early flag is set only when the lane is
free, and the lane is tested against ``port_held`` again, one cycle late,
before the lock. That test reads ``port_held`` padded with ones to 32 lanes,
so the candidate lane number always selects a flag and a number past 19
counts as held. After a reset no slot is locked and no window opens, so the
first lock of every slot takes two markers.

4.2.1 RS-FEC mode
~~~~~~~~~~~~~~~~~

The following table lists the ports that RS-FEC mode adds.

============== ====== ========================================================
Port           Dir    Description
============== ====== ========================================================
``fec_mode``   in     RS-FEC mode, a level (applied FEC_CTRL.ENABLE)
``drop``       out    One-cycle pulse, the FEC lane must search again
============== ====== ========================================================

With ``fec_mode`` high the engine serves slot 0 only, and slots 1 to 4 are
held clear. Stage 2 takes a chunk as a marker of FEC lane e (0 to 3) when
chunk bits 0 to 23 equal M0 to M2 of table entry e and bits 32 to 55 equal
their complement, with the lowest such entry named. ``map.lane[0]`` then
holds 0 to 3, ``held`` sets bits 0 to 3 only, and the fast rule reads bits 0
to 3 of ``port_held``. Markers of one FEC lane are interval x 5 chunks apart,
so the chunk count is three bits wider than the interval register, the
expected position is the (interval x 5)-th chunk after the last marker, and
an early candidate waits up to (``CFG.deskew_depth`` + 3) x 5 chunks. The
rules of the table above apply, with the changes given in the following
table.

============================================== =================================================
Event                                          Action in RS-FEC mode
============================================== =================================================
Locked slot, chunk at expected position        ``marker`` set and ``marker_seen`` pulses,
                                               whatever the content. A chunk other than the
                                               slot's own marker pulses ``mismatch[0]``
Fourth consecutive mismatch                    Lock dropped, ``drop`` pulses
Locked slot, own marker anywhere else          No action, and ``marker`` clear
Candidate at its expected position, no marker  Candidate dropped, ``drop`` pulses
``blk_lock[0]`` low                            Slot cleared, no ``drop``
``restart``                                    Every slot cleared at the next edge, no
                                               ``drop``
============================================== =================================================

Chunks have no sync header, so the slip rules of PCS mode do not apply, and
a lane that slips by a few bits is found by its mismatches alone. The front
end cannot see such a slip, so ``drop`` asks the port to restart its search
through ``fec_restart``. A candidate that misses its second marker shows that
the front end locked on a false or displaced marker, and without ``drop``
it would stay locked with no marker ever seen. A loss of ``blk_lock[0]`` or
a restart needs no ``drop``, because the front end is already searching.

The engine synthesizes to 2,873 cells with the RS-FEC compare. The worst
core-clock slack of the unit alone is +3 ps at 1.74 ns, on the interval x 5
sum, because the unit run gives ``interval`` half a cycle of input delay. In
the port ``interval`` comes straight from a register.

``dv/unit/tb_marker_lock.sv`` checks that ``drop`` never pulses in PCS mode
and that every slot locks again after a short spell of RS-FEC mode. It
raises ``restart`` with every new mode and interval, as the port does, and
leaves the interval field of ``marker_cfg`` at zero, so every lock shows that
the engine counts against ``interval``.
``dv/unit/tb_marker_lock_fec.sv`` runs four engines and the round window in
RS-FEC mode on chunk streams of its own, each physical lane carrying a
random FEC lane (a new assignment after every mode change) with marker
chunks at a random skew. A model written from the rules above predicts
``marker``, ``marker_seen``, ``mismatch``, ``drop``, the lock and the FEC lane
of every engine for every chunk, and the testbench acts as the port by
restarting a lane's chunk stream at its next marker after each ``drop``. The
sequence covers the first lock by the second marker, one corrupted marker,
four in a row, a slip that hides the markers, a loss of 5,000 chunks on the
latest lane and on the leading lane (whose marker leads the others by more
than the PCS early window in blocks), a false marker whose candidate is
dropped at its expected position, and three changes to PCS mode and back,
one with a reset.

4.3 Deskew buffers
------------------

``mtsu_deskew`` takes the four block streams of a port from marker lock,
stores every block in the ring of its PCS lane, aligns the 20 rings on one
marker round and reads them back a round at a time as five words in lane
order. It is split into ``mtsu_deskew_ring`` (pointers and occupancy of one
bank, four instances), ``mtsu_deskew_align`` (round window, alignment and
port faults), ``mtsu_deskew_reader`` (read sequencer, round register,
word output and skew) and ``mtsu_deskew_rows`` (the row reader of RS-FEC
mode, section 4.3.8).

4.3.1 Storage
~~~~~~~~~~~~~

Each physical lane has its own ``mtsu_ram_1r1w`` bank, written only by that
lane and at most once per core cycle, so writes never compete. A bank holds
five rings, one per slot, of D + 8 entries each, where D is
``CFG.deskew_depth``. Ring s occupies addresses s(D + 8) to s(D + 8) + D + 7,
and its pointers wrap by comparison with the last address of the ring. The
write and read addresses are selected by slot number from the five ring
pointers padded with zeros to eight, so the select never passes the last ring
and the bank keeps its size. The following table gives the bank sizes of the
tested builds.

===== =========== ============== =============
D     Ring        Bank entries   Bank bits
===== =========== ============== =============
16    24          120            11,880
64    72          360            35,640
128   136         680            67,320
===== =========== ============== =============

An entry is 99 bits wide and is laid out as in the following table, from
bit 0 upward.

=========== ======== ============================================
Bits        Field    Content
=========== ======== ============================================
65:0        blk      Block, sync header in bits 1:0
87:66       tag      Tag of the block
88          marker   Marker flag from marker lock
96:89       par[7:0] Even parity of payload byte n in par[n]
97          par[8]   Even parity of the sync header and marker flag
98          par[9]   Even parity of the tag
=========== ======== ============================================

Parity is checked on every read. A failed check sets ``perr`` on the block
and pulses the ``perr`` output for one cycle. The block is delivered as read.

4.3.2 Write side
~~~~~~~~~~~~~~~~

Input blocks are registered once and written in the following cycle. Every
valid block is written, whether or not the port is aligned, and a block with
a slot number of 5 or more is dropped. Each ring keeps the address of its
latest marker and its age, the number of entries written since that marker
with the marker included. The age saturates at 255, which is also its value
before the first marker.

4.3.3 Alignment
~~~~~~~~~~~~~~~

Markers of one round are recognized by a window. The first marker written
to any ring while no window is open opens one, and it closes (D + 3) x 8 core
cycles later, which is the window of ``mtsu_marker_round``. The window is
complete once every one of the 20 rings has written a marker in it. Because
the marker interval exceeds 2D + 8 blocks, no ring can write two markers
in one window.

The port aligns on a complete window when the port is enabled and not
aligned, and the slot-to-lane map holds 20 locked slots with distinct lane
numbers 0 to 19. The map may become valid after the last marker, as long as
the window is still open, so the round in which the last lane gains lock is
used. Alignment then sets each read pointer to its ring's latest marker and
each occupancy to that ring's age, and raises ``aligned`` two cycles after
the decision. When any ring's age exceeds D + 3 at the decision, the port
faults instead.

A window that closes incomplete raises a port fault when the map was valid
for the whole window and at least one window has closed since reset or
enable. The first window after reset or enable may have started before the
port could see the round, so it never faults. A window opened while aligned,
or in which a decision or fault was made, makes no further decision.

4.3.4 Reader
~~~~~~~~~~~~

While aligned, the reader takes a round when every ring holds at least one
entry and the round register it will fill is free. Taking a round lowers
every occupancy by one and records the occupancies before the decrement as
the depths of the round. The reader then reads slot s of every bank in its
cycle s, and one cycle later places the four blocks by lane number into one
half of a double-buffered round register. A round takes five read cycles, so
a round can be taken every five cycles against one arriving every 7.36. The
depths are selected by slot number, and the blocks of an output word by word
number, from copies padded with zeros to eight slots and eight words, so
neither select passes the end of its array.

The round whose last word is being loaded into the output register frees
its half in that same cycle, because the first placement of the next round
comes one cycle after its first read. With ``out_ready`` high and the reader
idle, word 0 of a round is valid 9 cycles after the last block of that round
is presented at ``in_valid``.

The round register issues the round as five words in lane order through an
output register, and holds a word while ``out_ready`` is low. The round's
marker flags are combined as they are placed. When all 20 are set the round
is a marker round and ``marker`` is set on all five words. When they
disagree the round is discarded and the port faults. Marker lock marks a
locked slot's marker by its position, so a marker whose content was hit by a
line error still carries its flag, is delivered as read, and causes no fault.

4.3.5 Outputs
~~~~~~~~~~~~~

The following table lists the fields of each output block.

=========== ===========================================================
Field       Value
=========== ===========================================================
blk, tag    Block and tag as written
phys        Bank (physical lane) that carried the block
depth       Occupancy of the ring when the round was taken, block included
perr        Parity check failed on read
=========== ===========================================================

After each marker round ``skew[k]`` is set to the depth of PCS lane k in that
round less the smallest depth of the round. It changes within five cycles of
the round's placement and holds until the next marker round.

4.3.6 Port faults
~~~~~~~~~~~~~~~~~

A port fault pulses ``fault`` for one cycle, drops ``aligned`` in the same
cycle and discards every round in the reader, including a word held at the
output. ``out_valid`` is low from that cycle on. Alignment restarts on the
next round that qualifies. The following table lists the causes.

================================= =========================================
Cause                             Condition
================================= =========================================
Ring too deep                     An occupancy exceeds D + 3 while aligned
Marker flags disagree             A round holds markers and other blocks
Lock lost or lane moved           A slot loses marker lock, or its lane
                                  number changes, while aligned
Skew out of range at alignment    A complete window with an age above D + 3
Incomplete round                  As described in section 4.3.3
================================= =========================================

Skew at the PMA of up to D blocks never faults. The front end adds up to
about 1.7 blocks of spread, and the reader may hold a round for up to five
cycles, so the occupancy of the earliest ring stays within D + 3. A ring can
gain at most one entry per cycle and the fault takes two cycles to act, so
no ring overflows its D + 8 entries before the fault.

4.3.7 Enable, restart and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``enable`` low the port does not align, and an aligned port drops
``aligned`` without a fault. Blocks are still written, so the rings keep
their latest markers. The core reset clears all control state, including
the ring pointers, ages and the window. ``out_valid``, ``aligned`` and
``fault`` are low in reset and in the first cycle after it.

``restart`` and ``fec_mode`` are registered together, and the rings, the
aligner and both readers take the mode one register later, so their mode
changes at the edge that ends their restart cycle. The write enable is then
decided a cycle ahead from the port's own ``fec_mode`` and ``restart``. In
the restart cycle the unit drops alignment without a fault, clears the
window, both readers, ``skew`` and the age and occupancy of the chunk rings,
returns the write pointer of ring 0 to address 0, and drops the block or
chunk written in that cycle. The other ring state is left as it is, because
no ring is read after a restart before it has written a marker after it, so
no entry written before the restart is delivered. ``aligned`` is low from
the second clock edge after ``restart``. Marker lock drops its locks on the
same pulse, so the port aligns again on the first marker round or codeword
after the lanes lock again. A restart follows a new interval in PCS mode as
well, although only the row reader uses the interval.

4.3.8 RS-FEC mode
~~~~~~~~~~~~~~~~~

In RS-FEC mode each physical lane carries one FEC lane as 66-bit chunks in
slot 0, and each bank holds one ring of 5(D + 8) chunks that spans the whole
bank (addresses 0 to 5D + 39). The ring uses the pointers and marker address
of slot 0 with the bank's last address as its wrap point, so the RAM, its
entry layout and parity are those of PCS mode. A chunk with a slot number
other than 0 is dropped. The ring keeps the address of its latest marker
chunk and its age in chunks, 10 bits wide and saturating at 1023, which is
also its value before the first marker chunk. The occupancy is counted in
chunks in a separate 10-bit register, and the slot occupancies rest at zero.

The alignment window is the one of section 4.3.3, since the marker chunks
of one codeword reach the rings within the same time as the markers of one
round. It is complete once the four rings have written a marker chunk, and
the port aligns when slot 0 of every bank is locked with distinct FEC lanes
0 to 3 (``map[l].lane[0]``). Alignment sets each read pointer to its latest
marker chunk and each occupancy to its age. An age above 5D + 15 at the
decision faults the port instead, and the other slots' rings are ignored.

While aligned, the row reader takes one row in every cycle in which all
four rings hold at least one chunk. There is no backpressure, and
``out_valid`` stays low. Taking a row reads ring 0 of every bank, lowers
every occupancy by one and records the occupancies before the decrement as
the depths of the row. One cycle later the four chunks are placed by FEC
lane through the map captured at alignment, so chunk x of the row comes from
the bank of FEC lane x, and the row leaves from a register in the next
cycle. The following table gives the fields of each row.

=============== ================================================================
Field           Value
=============== ================================================================
am              Set on all 20 rows of a marker codeword
row             Row index r, 0 to 19 from the marker chunk
chunk[x].blk    Chunk r of the codeword on FEC lane x, as written
chunk[x].tag    Tag of that chunk
chunk[x].phys   Bank (physical lane) that carried FEC lane x
chunk[x].depth  Occupancy of the ring in chunks when the row was taken, chunk
                included
chunk[x].perr   Parity check failed on read
=============== ================================================================

The reader counts rows 0 to 19 and codewords from 0 to ``interval`` / 4 - 1,
starting at the marker codeword of the alignment, and sets ``am`` on the
rows of codeword 0 of the count. Row 0 of a marker codeword must hold four
marker chunks, and no other row may hold one. A row that breaks either rule
is not delivered, no row leaves after it, and the port faults. A marker chunk
whose content was hit by a line error is still flagged by marker lock, so it
causes no fault. A parity error pulses ``perr`` and marks its chunk, as in
PCS mode.

After each row 0 of a marker codeword, ``skew[x]`` for FEC lane x (0 to 3)
is set to the depth of that lane in the row less the smallest depth of the
row, saturated at 255. Entries 4 to 19 read 0 in this mode. The entries
change three cycles after the row leaves and hold until the next marker
codeword.

A port fault is raised while aligned when a ring's occupancy exceeds
5D + 15 chunks, which is the D + 3 blocks of PCS mode in time. Skew at the
PMA of up to 5D chunks never faults, and the 25 chunks between the limit and
the ring size cover the two cycles that the fault takes to act. The other
causes of section 4.3.6 apply with FEC lanes in place of PCS lanes, and a
lane's lock or FEC lane is read from slot 0 of the map.

A change of mode always comes with a restart (section 4.3.7). In a build
with ``cfg.fec`` zero the mode registers are tied low, ``fec_mode`` and
``interval`` are ignored, ``row_valid`` is low and the row reader and chunk
rings are not built.

4.3.9 Ports
~~~~~~~~~~~

The ports of ``mtsu_deskew`` are listed in the following table.

=========== ====== ================ ========================================
Port        Dir    Type             Description
=========== ====== ================ ========================================
clk         in     logic            Core clock
rst_n       in     logic            Core reset, active low
enable      in     logic            Port enable
fec_mode    in     logic            RS-FEC mode (section 3.13)
restart     in     logic            Port restart, one-cycle pulse
interval    in     logic [15:0]     Marker interval of the port, in blocks
in_valid    in     logic [3:0]      Block valid per physical lane
in_blk      in     ml_blk_t [3:0]   Block, slot, tag and marker flag
map         in     ml_map_t [3:0]   Marker lock and lane number per slot
out_valid   out    logic            Word valid
out_ready   in     logic            Word accepted
out_word    out    dsk_word_t       Four blocks of a round in lane order
row_valid   out    logic            Row valid, RS-FEC mode only
row         out    fec_row_t        Chunk r of a codeword from every FEC
                                    lane, in FEC lane order
aligned     out    logic            Reader aligned
fault       out    logic            Port fault, one-cycle pulse
perr        out    logic            Parity error on a read, one-cycle pulse
skew        out    [19:0][7:0]      Depth of each lane less the smallest,
                                    last marker round or codeword
=========== ====== ================ ========================================

4.4 RS-FEC decoder, syndromes and key equation
----------------------------------------------

The first half of ``mtsu_fec_dec`` turns the rows of a codeword into
symbols, forms its syndromes and solves the key equation. It is built from
``mtsu_fec_regroup``, ``mtsu_fec_syndrome`` and ``mtsu_fec_keyeq``, which
hand on one result per codeword in order (section 3.12). Each takes
``clear``, which drops everything in flight, and resets only its control
state. The code and the symbol order are those of the interface
specification, section 10.2.

Field products use ``gf_mul`` of the package, which reduces the high bits of
the carry-free product with a table of α^10 to α^18. A constant multiply is
a bit matrix built at elaboration (``gf_const_matrix``), each output bit the
XOR of the input bits that its row selects (``gf_apply``). The wide
next-state logic (regrouped symbols, syndrome terms, cell updates, the
evaluator, the search sums and the group lists) is written inside the enable
of the register that takes it. Synthesis gives the same logic as from a
separate combinational block, and Verilator skips it in cycles without
work, so an idle decoder adds little to the simulation time of a port in
PCS mode.

Regrouping
~~~~~~~~~~

Row r holds lane bits 66r to 66r + 65 of each FEC lane and so completes the
lane positions m with 10m + 9 ≤ 66r + 65 that earlier rows left open. These
are the same on all four lanes, so the row gives the codeword symbols
4 M(r − 1) to 4 M(r) − 1 with M(r) = ⌊66 (r + 1) / 10⌋: 24 symbols (six per
lane) or 28 (seven per lane, ``out_wide``). Row 0 is narrow and row 19 wide.
Each lane keeps the top 9 bits of its last chunk. A row's 66 bits go above
them and the vector is shifted right by 9 − c, where c = 66r − 10 M(r − 1)
(0 to 8) is the number of bits carried, so symbol j of the lane lies at bits
10j to 10j + 9. ``out_sym[4j + x]`` is symbol j of lane x. The pattern comes
from a table of the 20 rows indexed by ``in_row.row``, so a row 0 restarts
it. The unit is used again on the read side of the codeword buffer. A clear
zeroes the carried bits, and a row in the cycle of a clear is dropped.

Syndromes
~~~~~~~~~

S_j = r(α^j) for j = 0 to 13 is formed by one Horner step per row,
S_j ← S_j α^(jn) + D_j, where n is 24 or 28 and
D_j = Σ_k sym_k α^(j(n − 1 − k)). Every constant multiply is a matrix of
XORs built at elaboration from the powers of α. The data term takes two
stages. The first forms each half of it, over symbol places 0 to 13 and 14
to 27, with the weights α^(j(27 − k)) of a wide row. The second adds the
halves and, for a narrow row, whose places 24 to 27 are zero, multiplies the
sum by α^(−4j). The syndrome registers then take the multiply by
α^(24j) or α^(28j), an XOR and, on row 0, a restart, so the loop holds one
constant multiply. ``syn.zero`` is registered from the last step together
with the syndromes. A last row is taken only when the codeword's row 0 was
taken since the last clear, so a codeword cut by a clear gives no syndromes.
Rows may come back to back across codewords, one codeword every 20 cycles.

Key equation
~~~~~~~~~~~~

The solver is the reformulated inversionless Berlekamp-Massey array (riBM)
of Sarwate and Shanbhag, with 3t + 1 = 22 cells. Cell i holds δ_i and θ_i,
and each iteration takes one cycle: δ_i ← γ δ_(i+1) + δ_0 θ_i, and when
δ_0 ≠ 0 and k ≥ 0 also θ_i ← δ_(i+1), γ ← δ_0 and k ← −k − 1, otherwise
k ← k + 1. The syndromes load δ_i = θ_i = S_i for i < 14, δ_21 = θ_21 = 1,
γ = 1 and k = 0. The cell path is a variable multiply and an XOR, since
δ_0 θ_i and γ δ_(i+1) are formed side by side, and no division is needed.
After 14 iterations δ_7 to δ_14 hold Λ with a nonzero scale, and
k = 14 − 2L, so ``fail`` is the sign of k. While L ≤ 7, Λ_0 is the product
of γ over the 14 iterations, which is never zero. The cells' δ_0 to δ_6 then
hold the high-order evaluator of riBM, which belongs with another form of
the error value, so Ω is formed apart, in the cycle after the iterations:
Ω_i = Σ_(j ≤ i) S_(i−j) Λ_j for i = 0 to 6, 28 variable multiplies into XOR
trees, from S_0 to S_6 held since the load. This Ω is S(x) Λ(x) mod x^7 with
the scale of Λ, and with the first root α^0 the error value at a root X^(−1)
is Ω(X^(−1)) / Λ_odd(X^(−1)). For a clean codeword every δ_0 is zero, the 1
of δ_21 shifts down to δ_7, and Λ = 1, Ω = 0.

The array holds one codeword. New syndromes may load it 15 cycles after the
previous ones, and the syndrome unit gives them at most once in 20 cycles.

Latency
~~~~~~~

============================================ ==============================
From and to                                  Cycles
============================================ ==============================
Row in (``in_valid``) to regrouped row       1
Regrouped last row to ``syn_valid``          3
``syn_valid`` to ``key_valid``               16 (load, 14 iterations, Ω)
Row 19 in to ``key_valid``                   20
Shortest spacing of ``syn_valid`` accepted   15
============================================ ==============================

Assertions
~~~~~~~~~~

The regrouping asserts rows in order within a codeword, row numbers below 20
and zeros in places 24 to 27 of a narrow row. The syndrome unit asserts one
output per codeword taken whole, three cycles after its last row, with 20
rows taken and ``zero`` matching the syndromes. The solver asserts that
syndromes never arrive while it iterates, one key per syndrome set at a
latency of 16 cycles, and that a clean codeword gives a constant nonzero Λ,
Ω = 0 and no ``fail``.

Implementation results
~~~~~~~~~~~~~~~~~~~~~~

The following table gives synthesis results of each unit alone for ASAP7 at
the slow corner and a 1.739 ns clock, with ideal clocks, from
``tools/synth.sh`` on the three units. The worst setup paths of all three
start at input ports, which the constraints give half a cycle: the row
number that selects the shift of every lane, the data term of the first
half, and ``syn_valid``, which starts the load of the 440 cell registers. In
the decoder the syndrome registers drive the solver directly.

============================= ========== ========== ==========
Quantity                      Regroup    Syndromes  Key eq.
============================= ========== ========== ==========
Cells                         1,558      7,675      13,717
Registers                     323        571        676
Area                          228 µm²    1,148 µm²  1,708 µm²
Worst setup slack             +105 ps    +183 ps    +141 ps
Register to register          +776 ps    +270 ps    +378 ps
Setup slack, layout estimate  +124 ps    +113 ps    +100 ps
Worst hold slack (fast)       +40 ps     +34 ps     +32 ps
============================= ========== ========== ==========

Unit test
~~~~~~~~~

``dv/unit/tb_fec_front.sv`` chains the three units. It has its own field
arithmetic from log and antilog tables, builds g(x) and encodes random
messages, all-zero and all-one messages by division of m(x) x^14 by g(x),
and adds 0 to 14 random symbol errors, errors in symbols 0 and 527, and
errors c x^m ∏_(j<d) (x − α^j) for d = 7 to 13, whose locators are longer
than 7. It cuts the codewords into lanes and rows as section 10.2 gives,
with random values in every other field of the row. It checks every
regrouped row (range, flags, symbols and zero places), the syndromes against
a direct evaluation, ``zero`` and ``fail`` against a Berlekamp-Massey with
inversions, Λ against that locator up to its scale, Ω against
S(x) Λ(x) mod x^7, and for up to 7 errors that the roots of Λ among the 528
positions are exactly the error positions and that Ω / Λ_odd gives each
error value. Outputs are checked at their fixed latencies. Rows run back to
back, with short and long gaps, with a row 0 in the middle of a codeword,
with a clear at each cycle from a codeword's last row to its key, with a
clear on row 1, 2, 3 or 4, while row 0 is in each stage of the syndrome
unit, which must drop the codeword, and across a reset with rows in every
unit. The row after a clear is checked with zeros in its carried bits.


4.5 RS-FEC decoder, search, buffer and blocks
---------------------------------------------

The second half of ``mtsu_fec_dec`` finds the errors of each codeword,
holds its rows until the result is known, corrects them and cuts the
message into 257-bit transcoded blocks. It is built from
``mtsu_fec_search`` with ``mtsu_fec_inverse``, and ``mtsu_fec_buffer`` with
``mtsu_fec_cut``. The rows of the input go both to the first half and to
the buffer, and the search passes one result per codeword, in order, to the
buffer. Every unit takes ``clear``, which drops everything in flight, and
resets only its control state.

Error search
~~~~~~~~~~~~

Position i (0 to 527, transmission order) has the locator α^(527 − i), so
the search evaluates Λ, Λ_odd and Ω at α^(496 + i). It takes 27 positions
per cycle in 20 steps. On ``key_valid`` term k of each polynomial is loaded
as its coefficient times α^(496k), and each step multiplies it by
α^(27k), so the loop closes over one constant multiply. Position 27s + g of
step s is the sum of the terms times α^(gk), 15 constant multiplies per
position, with the even and odd parts of Λ kept apart. A root is a position
below 528 where the two parts are equal. The hits, Λ_odd and Ω of a step are
registered and then placed in a list of seven in two stages. Root counts are
thermometer codes that saturate at eight. The first stage splits the 27
positions into three groups of nine and packs the hits of each group into a
local list of up to seven entries, by a chain of at most nine multiplexers.
It also registers the count of each group and the sum of the counts of the
groups ahead of it. The second stage adds the roots of earlier steps to
these sums and shifts each local list to its first free slot, so the count
of the codeword closes over one thermometer addition. The codeword's key
fields move with each stage, so a key may load in the cycle of the previous
codeword's last step.

The codeword is clean when ``key.zero`` is set. It is uncorrectable when
``key.fail`` is set, Λ is zero, BYPASS_CORR is set, or the root count
differs from the degree of Λ. Otherwise each root is corrected. The list is
then copied out, and its seven entries pass one per cycle through
``mtsu_fec_inverse``, which forms Λ_odd^1022 in four stages of squarings
and one variable multiply each, and a last multiply by Ω gives the error
value. The result holds seven ``fec_fix_t`` entries, a valid bit for each
and the verdict. An uncorrectable or clean codeword has no valid entry.
BYPASS_CORR is sampled with the key.

Codeword buffer
~~~~~~~~~~~~~~~

Rows are written, one cycle after they arrive, to a ring of 128 rows in an
``mtsu_ram_1r1w``. An entry holds the four 66-bit chunks and eight even
parity bits, each over 33 bits. Row r of a codeword is written at the
codeword's first entry plus r, and the codeword is committed by its last
row. A row 0 restarts the open codeword in place, and a row that is not the
next one of the open codeword is dropped, as are rows after a clear until a
row 0. A codeword cut off in this way leaves nothing in the ring, and the
syndrome unit gives it no syndromes. Row 0 of a codeword also opens one of
eight records in flops. A record holds the marker group flag, the tag,
physical lane, ring depth and deskew parity mark of the four chunks of row
0, and later the verdict and corrections from the search, with BYPASS_IND
sampled at that time. The search results arrive in codeword order, so the
record to fill is the next one in turn.

The read side reads the rows of the oldest record once it has its verdict,
one per cycle, and frees each ring entry as it is read. Read data pass a
second ``mtsu_fec_regroup`` and the corrections are added to the symbols.
The place of each correction in the row is found a stage ahead from a table
of the first symbol of each row, so the correction stage is an AND-OR of
seven values per symbol.

Blocks
~~~~~~

``mtsu_fec_cut`` shifts each corrected row into a window of three rows of
28 symbols, where a narrow row fills the lower 240 bits. Row r ends at
codeword bit 40 ⌊66 (r + 1) / 10⌋, so block j is complete with row j + 1
at the latest and starts no earlier than row j − 1. Each step therefore
emits at most one block at a fixed place in the window: block 0 with row 1,
block r − 1 with row r, and block 19 of the previous codeword with the next
row 0. When no next codeword is ready, the read side sends a flush step
without a row for block 19. A block takes one stretch of bits from each
row of the window that holds part of it. The shifts and masks of the
stretches of all 20 cases are built at elaboration, so the cut is a 20-way
AND-OR of shifted windows. Blocks 0 to 4 of a marker codeword are dropped,
and block 5 leaves with ``am`` set. A codeword takes 20 steps, and a flush
only fills an idle cycle.

Blocks are written to a store of 32 blocks in an ``mtsu_ram_1r1w``, each
with its codeword's tags and marks, and leave through a three-entry output
FIFO. A codeword's blocks leave the store only after its row 19 has passed
the parity check, so a parity error in any row marks every block of the
codeword. A row is read only while the store has room for every block of
the steps in flight, so the store never overflows and backpressure is taken
up by the ring. ``mrk`` is held in a four-entry FIFO filled when block 5 of
a marker codeword is cut. ``mrk_valid`` is high while that block is offered
(``out_valid`` with ``am``), and ``mrk`` is taken with the block's
transfer, so no path runs from ``out_ready`` to an output.

The following table gives the marks of each block.

=============== ====================================================
Field           Set when
=============== ====================================================
``err``         The codeword is uncorrectable and BYPASS_IND is clear,
                or a row of the codeword failed the buffer parity check
``bad``         The codeword is uncorrectable, a row failed the buffer
                parity check, or the row 0 chunk of FEC lane 0 carried
                a deskew parity mark
``tag``         Row 0 chunk of FEC lane 0, with ``phys`` and ``depth``
=============== ====================================================

Results and restart
~~~~~~~~~~~~~~~~~~~

``evt`` is registered from the search result, so ``done`` pulses once per
codeword taken whole, in order, ahead of its first block. ``sym[x]`` counts
the corrections whose position modulo 4 is x. A run counter counts
uncorrectable codewords in order and a clean or corrected codeword ends the
run. On the third, the run starts again and ``restart`` pulses with that
codeword's ``done`` unless BYPASS_IND is set. The run counts while
BYPASS_IND is set as well, and a clear starts it again. ``perr`` pulses
once for each codeword with a buffer parity error, when its row 19 is
checked.

A clear or reset drops every codeword in flight: records, ring, block store,
output FIFO and the search and divider pipelines. A codeword cut off by a
clear or reset gives no result and no block.

Latency and storage
~~~~~~~~~~~~~~~~~~~

The following table gives the latencies with ``out_ready`` high, measured in
the unit test with the solver of section 4.4.

============================================ ==============================
From and to                                  Cycles
============================================ ==============================
``key_valid`` to search result               35
Row 19 in to search result                   55
Row 19 in to block 0 of the codeword out     80
Row 0 in to block 0 out                      99
Spacing of codewords at every stage          20
============================================ ==============================

The following table gives the storage of one decoder.

=========================== ============== ===================================
Store                       Size           Built as
=========================== ============== ===================================
Row ring                    128 x 272      ``fakeregfile_64x64``, 2 x 5 tiles
Block store                 32 x 300       ``fakeregfile_32x46``, 1 x 7 tiles
Codeword records            8 x 291        flops
Output FIFO                 3 x 299        flops
Marker chunk FIFO           4 x 140        flops
Cut window                  840            flops
Search, list and divider    about 2,000    flops
=========================== ============== ===================================

The ring holds 6.4 codewords. Back to back at one row per cycle, a row
waits about 99 cycles to be read, so the ring holds about five codewords at
most. The unit test saw a peak of 79 rows, with output stalls of 60 cycles
at line rate.

Implementation results
~~~~~~~~~~~~~~~~~~~~~~

The following table gives synthesis results for ASAP7 at the slow corner
and a 1.739 ns clock, with ideal clocks, from ``tools/synth.sh``. The
buffer includes ``mtsu_fec_cut`` and its second regrouping, and its area
includes 2,870 µm² of macros. The decoder includes the units of section
4.4, and its worst path runs through the correction table of the buffer.
The worst path of the search alone runs from the ``key_valid`` port to the
step base under the port delay of the constraints. Its worst path between
registers runs from the root count to the list, with 248 ps to spare, and in
the decoder every path of the search has more than 240 ps to spare.

============================= ========= ========= ========= ========= ==========
Quantity                      Search    Inverse   Cut       Buffer    Decoder
============================= ========= ========= ========= ========= ==========
Cells                         16,408    712       4,787     26,205    68,338
Registers                     2,081     74        776       5,683     9,345
Area                          2,376 µm² 98 µm²    702 µm²   6,670 µm² 12,386 µm²
Worst setup slack             +80 ps    +285 ps   +281 ps   +260 ps   +153 ps
Setup slack, layout estimate  +104 ps   +172 ps   +100 ps   +120 ps   +102 ps
Worst hold slack (fast)       +22 ps    +22 ps    +44 ps    +14 ps    +11 ps
============================= ========= ========= ========= ========= ==========

The table was measured before the field arithmetic moved into the register
enables. ``make synth-units`` of the decoder after that change gives 66,631
cells, 9,345 registers, 12,157 µm² and +35 ps of setup slack, on a path
from the ``row`` port into the regrouping registers under the port delay of
the constraints, and +11 ps of hold slack.

Assertions
~~~~~~~~~~

The search asserts that a key arrives only at the last step of the previous
search, that the divider is idle when a list is ready, that the root count
is a thermometer code, group sums that grow along the step, at most one
list entry for each slot, at most seven corrections per codeword and none
for an uncorrectable one. The inverse asserts its result times its input is one.
The cut asserts rows in order, a flush only while block 19 waits and at
most one case chosen, and checks at elaboration that the stretches of every
case fill its block once. The
buffer asserts rows in order within an open codeword, no overflow of the
ring, the records, the block store, the check results, the output FIFO and
the marker FIFO, a verdict only for a stored codeword, regrouped rows
aligned with the read pipeline, and ``out`` stable while ``out_valid`` is
high and ``out_ready`` low. The top asserts one ``done`` per codeword taken
whole and ``mrk_valid`` exactly while a block with ``am`` is offered.

Unit test
~~~~~~~~~

``dv/unit/tb_fec_back.sv`` is a smoke test of the whole decoder. It has its
own field arithmetic and a systematic encoder by division of m(x) x^14 by
g(x), checks that every codeword has zero syndromes, and adds 0 to 7 random
symbol errors, or 8 to 20 for an uncorrectable codeword. Rows carry random
tags and depths. Every block is checked against the encoded codeword, or the
received one when uncorrectable, with its slot, ``am``, ``err``, ``bad`` and
tags, and every ``evt``, ``restart``, ``perr`` and ``mrk``. It runs every
error count back to back, marker codewords with deskew parity marks, runs
of uncorrectable codewords, BYPASS_IND and BYPASS_CORR, a bit flipped in
the ring in rows 0, 11 and 19, random codewords at line rate with
``out_ready`` low in a random quarter of the cycles, and again with
``out_ready`` low for 60 cycles in every 200, a clear and a reset in
mid-codeword, rows without their row 0 after a clear, a codeword cut by a
new row 0, and random codewords back to back.


4.6 Descrambler and decoder
---------------------------

``mtsu_pcs_decode`` accepts one ``dsk_word_t`` per cycle into a two-word
FIFO, which keeps ``in_ready`` a register output. The word at the head of
the FIFO is descrambled and its blocks are classified in the same cycle as
it moves into the decode stage. The decode stage tracks the open frame and
fills the output registers. A word accepted at edge n leaves at edge n + 2
when the FIFO is empty. ``in_ready`` is low during reset and in the first
cycle after it, in RS-FEC mode and in the abort cycle of a port restart, and
otherwise falls only when the FIFO holds two words, which happens only after
a word was split.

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
pulses with every ``eof_cancel``. ``blk_err`` gives the number of stray
blocks of the table in each output word or part of a word (0 to 4, a width of
``BLK_ERR_W``), and is zero in the cycle of an abort.

A marker word goes to ``mrk`` under ``mrk_valid`` with its word index and
the ``perr``, ``phys``, ``depth`` and ``tag`` of each block, and produces no
output word. It never touches the open frame.

A ``fault`` pulse, a falling ``aligned`` or a port restart (``restart``)
aborts the stream. The FIFO and the decode stage are flushed, so accepted
words that have not been decoded are discarded. The decoder registers
``restart`` together with ``fec_mode``, so the port's input delay never
reaches the abort logic, and a restart aborts in the first cycle of the new
mode. Neither input is ready in that cycle, because a word taken then would
be flushed with the old stream. If a frame is open it ends with an output word that carries
only an ``eof`` at block 0 with no bytes, ``eof_err`` set, ``eof_cancel``
when no data byte had been delivered, and ``eof_perr`` as collected so far.
Start numbers continue across an abort.

4.6.1 RS-FEC mode
~~~~~~~~~~~~~~~~~

In RS-FEC mode the words come from the RS-FEC decoder on ``fec_valid``,
``fec_ready`` and ``fec_word`` (``fec_word_t``), one 257-bit transcoded block
per transfer, and ``in_ready`` stays low. In PCS mode ``fec_ready`` stays
low. The port sends a restart with every change of ``fec_mode``, and the
decoder applies the new mode in the cycle in which the registered restart
aborts the stream (section 4.6). The decoder keeps no copy of the previous
mode. The mode leaves reset as PCS mode, and a build with ``cfg.fec`` zero
has no transcoder and reads the mode as zero.

``mtsu_fec_transcode`` holds one word in a register stage ahead of the FIFO
and turns it into four 66-bit blocks of scrambled payload, so the FIFO, the
descrambler and the decode stage run unchanged in both modes. The stage
keeps its own copy of the last 58 scrambled payload bits of the stream,
cleared with the descrambler's history on reset and abort, because the type
of the first control block must be restored a cycle before the descrambler
sees the word. Both copies advance over the same words in the same order,
so they never differ. A word accepted at edge n leaves at edge n + 3 when
the FIFO is empty, one cycle later than in PCS mode. ``fec_ready`` is low
during reset and in the first cycle after it, while the applied mode is PCS,
in the abort cycle of a restart (so it rises two cycles after a change of
``fec_mode`` at the earliest), while the stage holds a word that the FIFO
cannot take, and for at least one cycle at each marker event.

The stage rebuilds a transcoded block ``xc`` as follows.

1. With ``xc[0]`` set, block m is a data block with payload
   ``xc[64m+1 +: 64]``.
2. With ``xc[0]`` clear, ``xc[1+m]`` set makes block m a control block, and
   the first control block f is the lowest such m. Payload bits that stand
   ahead of bit 4 of block f are ``xc[5+q]`` for stream bit q, and those
   after bit 7 of block f are ``xc[1+q]``.
3. Payload bits 0 to 3 of block f are descrambled against the history and
   the word's earlier bits (out[q] = s[q] ^ s[q-39] ^ s[q-58]). The result is
   the low nibble of one of the 15 control types of the interface
   specification, section 10.3, and that type's high nibble h is scrambled
   into bits 4 to 7 of block f as s[q] = h ^ s[q-39] ^ s[q-58].

Every tap of step 3 lies either in the previous word or ahead of bit 4 of
block f, so the restored bits never depend on one another and the stage
needs no serial chain. The following table gives the cases that do not
decode as the transmitter sent them.

=================================== ==========================================
Case                                Result
=================================== ==========================================
``fec_word.err`` set                Four error blocks (header 00). The bits
                                    are rebuilt as usual, so the history stays
                                    continuous.
``xc[0]`` clear, no control flag    Four error blocks. The word is cut as if
                                    block 0 were its first control block.
Kept nibble 0, which names no type  Four error blocks. The removed bits are
                                    rebuilt with h = 0.
First data word after a restart     All four blocks are ignored, since a type
                                    restored in block 0 came from an empty
                                    history. No frame opens or closes and no
                                    ``blk_err`` is counted.
=================================== ==========================================

A marker codeword's word with ``am`` set arrives with ``fec_mrk_valid`` and
``fec_mrk`` (``fec_mrk_t``). The stage first passes a marker entry that
leaves as one ``mrk`` with ``word`` 0 and block i holding the ``tag``,
``phys``, ``depth`` and ``perr`` of FEC lane i, and then the word itself, so
the marker event reaches the stamp calculator ahead of every start of that
codeword and after every start before it. Marker entries do not advance
either history.

Start records carry the position ``pos`` in aggregate bits in both modes,
66 x ``lane`` in PCS mode. In RS-FEC mode ``lane`` is 0, ``phys``, ``tag``
and ``depth`` come from the word, ``fault`` is ``fec_word.bad``, and a start
in block m of slot j has pos = 257 j + 5 + 64 m, less 4 when m is after the
first control block. ``bad`` touches only the start records, so ``eof_perr``
stays clear in RS-FEC mode. ``depth`` in start and marker records is 10 bits
wide and is zero-extended in PCS mode.

The following table lists the ports that this mode adds to
``mtsu_pcs_decode``. The module takes the configuration struct as its ``CFG``
parameter.

============== ====== ============= ============================================
Port           Dir    Type          Description
============== ====== ============= ============================================
fec_mode       in     logic         RS-FEC mode, a core-domain level
restart        in     logic         Port restart, a one-cycle pulse
fec_valid      in     logic         Transcoded block valid
fec_ready      out    logic         Transcoded block accepted
fec_word       in     fec_word_t    Transcoded block, slot, marks and tags
fec_mrk_valid  in     logic         Marker chunks valid, with the ``am`` word
fec_mrk        in     fec_mrk_t     Marker chunks of the four FEC lanes
============== ====== ============= ============================================

The restoration adds a priority pick of block f, a 4:1 selection of the
kept nibble and of its taps, two XOR levels and a 15-entry table to the
stage, and ends at the FIFO registers. The descrambler path from the FIFO
head is the same as in PCS mode.

``dv/unit/tb_pcs_decode.sv`` checks this mode under ``+fec``. Its transmitter
scrambles a stream of frames and transcodes every four blocks into a word of
a codeword, with slots 0 to 19, slots 5 to 19 and a marker event in marker
codewords, and random gaps. Its own receiver rebuilds each word bit by bit
from the rules above and checks that a clean word returns the transmitter's
blocks whenever its history matches the transmitter's. The reference decoder
then predicts every frame byte, start record (number, position, tags and
fault) and marker event, in order. The run sweeps each of the 15 types as the
first control block after data blocks at each of the four positions, and
injects unknown kept nibbles, words with no control flag, ``err`` inside
frames, a port fault, a drop of ``aligned``, a port restart with the mode
kept, a core reset in mid-traffic and a mode change each way with its restart
pulse, each with a frame open. The PCS run also has a restart with the mode
kept and a frame open.

4.7 Lane-time tracker
---------------------

``mtsu_lane_tracker`` estimates, for one physical lane, the time base at the
lane edge that set the last sampled lane cycle count, and the lane period. One
instance serves each physical lane.

The following table lists the ports.

============= ========= ======================================================
Port          Direction Meaning
============= ========= ======================================================
``trk_cfg``   in        Loop gains, residual threshold and settling count
``tb``        in        Time scale to fit to, the nominal time N in the ports
``rate``      in        Its rate (ns per core cycle, 40 fraction bits), ``RATE_NOMINAL`` in the ports
``lane_gray`` in        Gray lane cycle count from the lane domain
``trk``       out       Estimate (``t_last``, ``c_last``, ``ui``) and status
``reacq``     out       One-cycle pulse when acquisition restarts
``gray_jump`` out       One-cycle pulse when a sample moved by more than one step
============= ========= ======================================================

Sampling
~~~~~~~~

The Gray count passes a two-stage ``mtsu_sync`` and is converted to binary.
The constraints bound the path from the lane's Gray register to the first
synchronizer stage to one core period, so that every sample is one of two
adjacent codes.
The value that leaves the synchronizer in the cycle after core edge k + 1 was
sampled at edge k, and ``tb`` is registered once so that each count is paired
with E(k), the time base of its own sampling edge. Each sample is classified
by its step from the previous sample: 0 (same), +1 (advance) or anything else
(jump). A sampled count c means that lane edge c came before edge k and lane
edge c + 1 did not.

Loop
~~~~

The loop state is the phase φ = T − E(k), where T is the estimated time of the
lane edge that set the sampled count. φ is a signed value in ns with 18
fraction bits (24 bits, range ±32 ns), so every loop add is one 24-bit stage.
At each sample the loop computes

* φ ← φ − (E(k) − E(k−1)) + P (advance) or φ − (E(k) − E(k−1)) (same),
* e = −φ − P/2, the sample time less the mid-point of the predicted cycle,
* φ ← φ + e · 2^−kp_shift, applied four samples later,
* F ← F + e · 2^−ki_shift, with e read as core cycles.

F is the frequency state in core cycles per lane cycle with 40 fraction bits
and resets to 575 / 402.83203125. It is held in three 14-bit segments, each
taking the carry of the one below a cycle later, and the segments are
realigned before use. The period is P = F × ``rate``, computed from F with 23
fraction bits and the rate with 31 fraction bits. Products of a nibble of F
and a byte of the rate are formed first and joined into products of single
bytes, then into bytes of F times halves of the rate, which are paired into
four partial products and summed in 16-bit digits. F passes an operand
register first, so P follows F by eight cycles. The rate word is registered on
entry and reaches P eight cycles after it changes on ``rate``. A change of the
rate word therefore rescales P without disturbing the fit. Because e is read
as cycles, the integral gain is scaled by 1 / ``rate`` (about 0.575). Both
operand registers are duplicated, with one copy of F for each byte of the
rate and one copy of the rate for each byte of F, so that every operand bit
drives a single group of products.

The time base difference is taken from the low 24 bits of ``tb``, so the fit
follows the published time base exactly, including its truncation to 16
fraction bits.

Each loop add is a single 24-bit stage with nothing ahead of it. Each count
is compared with the previous count and its successor in the stage that
converts it to binary. The next stage classifies the step from the two
results, and selects and registers the increment less the correction
(P − (E(k) − E(k−1)) or −(E(k) − E(k−1))). The P used there is therefore
one cycle older than in the phase add, which a period that moves by parts
per billion does not notice. The increment is zero while the loop is held.

Outputs
~~~~~~~

``trk`` is registered and describes one sample. ``t_last`` is E(k) + φ,
formed in three 24-bit segments with registered carries. The low segment is
a carry-select add of two 12-bit halves. ``c_last`` is the sample's count,
and ``ui`` is the period used for that sample divided by 64,
that is P with 34 fraction bits. The estimate for the sample taken at core
edge k is visible in the cycle after edge k + 8. ``t_last`` and ``c_last``
are only meaningful while ``acquired`` is high.

Acquisition and status
~~~~~~~~~~~~~~~~~~~~~~

The following table gives the tracker states.

======== =====================================================================
State    Behavior
======== =====================================================================
IDLE     After reset, until the synchronizer holds a sample
ACQ      Loop running, fewer than ``settle`` cycles since the restart
LOCK     Loop running, ``settle`` cycles reached
HOLD     Count unchanged for four samples, loop held
======== =====================================================================

A restart sets φ to −P/2 on the restarting sample, reloads the nominal F,
clears the residual filter and discards corrections still in the pipeline.
Its causes are listed below.

=========================== ============================= ==========
Cause                       Pulses                        Next state
=========================== ============================= ==========
First sample after reset    none                          ACQ
Gray jump in ACQ or LOCK    ``gray_jump`` and ``reacq``   ACQ
\|e\| of 8 ns or more       ``reacq``                     ACQ
Count moves in HOLD         ``reacq``, and ``gray_jump``  ACQ
                            if the move is a jump
=========================== ============================= ==========

A jump is any step other than 0 or +1, including a step back. A count that
does not change for four consecutive samples (two is the most a running lane
can give) moves the tracker to HOLD, which covers a lane held in reset and a
recovered clock that stops. The loop is held there and restarts when the
count moves again, so a lane that resumes with legal steps never continues a
wound-up fit. ``gray_jump`` and ``reacq`` are visible in the cycle after core
edge k + 4 for a sample taken at edge k.

``acquired`` is high exactly in state LOCK. ``degraded`` is high whenever
``acquired`` is low, and in LOCK when the filtered error exceeds
``resid_thresh``. The filter is a running mean of e with a time constant of
1,024 cycles, so it measures the bias of the fit rather than the spread of the
single-sample error, which is uniform over one lane period. Both flags change
with the estimate they describe. After a restart ``acquired`` stays low for
``settle`` + 1 cycles, which is far longer than the 2 µs a block can spend
between the PMA and the stamp calculator, so a restart between a frame's
start and its stamp always leaves that stamp invalid.

Defaults
~~~~~~~~

The reset values in ``TRK_CFG_DEFAULT`` are given below.

================ ======== ====================================================
Field            Default  Meaning
================ ======== ====================================================
``kp_shift``     9        Proportional gain 2^−9
``ki_shift``     20       Integral gain 2^−20 (cycles per ns)
``resid_thresh`` 6554     0.1 ns, ns with 16 fraction bits
``settle``       16384    Cycles from restart to ``acquired`` (28.5 µs)
================ ======== ====================================================

With these gains the loop averages over many walks of the sampling phase
through the lane cycle (575 / 402.83 lies close to 10 / 7, so the walk
repeats about every 1,700 cycles), and its error is within the limits below
as soon as ``acquired`` rises, for any phase and any lane offset up to
±100 ppm.

Measured results
~~~~~~~~~~~~~~~~

The unit testbench drives a lane clock with random phase and offset against
the 575 MHz core clock and takes the true time base of each lane edge by
interpolating its own time-base model. The following table gives the tracker
error after settling, with 40,000 samples per case from one Verilator run
each. Every case passes in both simulators.

================================ ============ ============ ===================
Case                             Phase rms    Phase max    Period error max
================================ ============ ============ ===================
Offset −86 ppm                   3.9 ps       10.9 ps      14.3 fs
Offset +100 ppm                  3.4 ps       10.0 ps      12.4 fs
Offset −100 ppm                  5.3 ps       15.6 ps      19.1 fs
Rate word +50 ppm in mid-run     3.9 ps       11.0 ps      14.3 fs
================================ ============ ============ ===================

The testbench limits are 20 ps rms, 80 ps peak and 20 fs period error. The
period error is not checked for 16 cycles after a rate change, while the new
rate passes the multiply. The testbench also checks the recovery from a Gray
jump, a 100 µs stopped clock (no jump), a 100 µs lane reset and a core reset
in mid-run, each followed by a new fit within the same limits.

The unit alone has been synthesized at the slow corner
(``make synth-units``), with 7,028 cells in 1,291 um^2. Under ideal clocks
with wire loads by fan-out it meets the clock by 133 ps (+214 ps by the
layout estimate), and hold at the fast corner by 31 ps. In the whole design
(``make synth``) the worst tracker path meets the clock by 21 ps in the same
view, on the increment select of the classification stage.

The delayed time-base segment that the edge time adds to is equal in the four
trackers of a port. Its last register carries a keep attribute, because
synthesis otherwise merges it across the trackers, and one register then
drives the edge-time adders of every lane.

4.8 Stamp calculator
--------------------

``mtsu_stamp`` turns the tag of every start record into a time-of-day stamp.
It maps lane tags onto the nominal time N with the tracker state of the lane
that carried them, removes the deskew offset of the start's lane measured
from the last marker round (or marker codeword in RS-FEC mode) and places the
start at its position in the aggregate stream, counted in aggregate bits. It then maps that instant to the time base through the
history set (section 3.11), adds the port latency and asymmetry and converts
the result to time of day. One instance serves each port. It is split into
``mtsu_stamp_map`` (mapping multiply), ``mtsu_stamp_offsets`` (marker rounds
and the offset set), ``mtsu_stamp_convert`` (window, horizon, selection of
the change, latency, asymmetry and time of day), ``mtsu_stamp_scale`` (span
times rate) and ``mtsu_stamp_add`` (two-stage adder in segments of 24 bits,
or 16 bits for the final adds of the two multiplies, whose 24-bit segments
missed the slow corner by up to 29 ps in the default build). Every
carry-save reduction, here and in the rate history unit, is an instance of
``mtsu_csa_tree``. Each of its levels reduces consecutive triples of operands
from the front and passes the rest on behind them, until the number of
outputs that the instance asks for is left.

The following table lists the ports.

================= ========= =====================================================
Port              Direction Meaning
================= ========= =====================================================
``port_cfg``      in        ``latency`` and ``asym``, signed tb units
``hist``          in        History set (``rate_hist_t``)
``trk[3:0]``      in        Tracker estimate and status of each physical lane
``trk_reacq``     in        Acquisition restart pulse of each tracker
``aligned``       in        Deskew alignment
``fault``         in        Port fault pulse
``fec_mode``      in        RS-FEC mode of the port, a level
``restart``       in        Port restart, a one-cycle pulse
``start_valid``   in        Start record qualifier
``start``         in        Start record (``start_rec_t``)
``mrk_valid``     in        Marker word qualifier
``mrk``           in        One of the five words of a marker round, or the
                            word of a marker codeword
``stamp_valid``   out       Stamp qualifier
``stamp``         out       Stamp (``stamp_t``)
``zstep_req``     out       Request for a zero-size step of the time of day
``offsets_valid`` out       A complete offset set that is not invalid is held
``offset[19:0]``  out       Offset of each PCS lane in tb units, zero when
                            cleared. In RS-FEC mode entries 0 to 3 hold the
                            FEC lanes and the others read zero.
``stamp_invalid`` out       Pulse with every stamp whose status is invalid
================= ========= =====================================================

4.8.1 Stamp definition
~~~~~~~~~~~~~~~~~~~~~~

All values below are integers in tb units (ns with 16 fraction bits) unless
stated. The trackers fit lane edges to N, so ``t_last`` and ``ui`` lie on the
N scale. A tag (c, j) on physical lane p is mapped with that lane's tracker
state (``t_last``, ``c_last``, ``ui``) as

* n = (64 (``c_last`` − c) − j) mod 2^22, read as a signed 22-bit number,
* M = ``t_last`` − sign(n) ⌊\|n\| × ``ui`` / 2^24⌋ (mod 2^64).

M is the time of bit j of lane word c. A tag newer than ``c_last`` gives a
negative n and is extrapolated.

For a marker round with mapped marker times M_0 to M_19 (indexed by PCS lane),
the offset of lane k is O_k = M_k − min(M_0 .. M_19), formed from differences
taken modulo 2^32. The earliest marker belongs to the fastest physical lane,
so the offsets do not depend on which physical lane carries which PCS lane.

For a start on lane k at position p (``start.pos``, in bits of the
aggregate stream) with mapped time M, the instant of the start on the N
scale is

  X = M − O_k + ⌊p × 5206021 / 2^13⌋,

where 5206021 / 2^13 is one aggregate bit, B = 65536 / 103.125 tb units
(9.697 ps), rounded to 13 fraction bits. The constant lies 0.023 units per
codeword of 5,280 bits above B, so the truncated term is never more than
0.03 units above p × B or 1 unit (15 fs) below it for p up to 5279. In PCS
mode p = 66k, and the term equals k × ``AGG_BLOCK_TB`` exactly for every PCS
lane (the largest change from the k × 640 ps term is zero), so PCS stamps
are unchanged. X then equals W(r) + k × 0.368 T on the N scale, where W(r)
is the earliest time at which the first bit of any lane's block of the
start's round crossed the PMA. The conversion uses the history set named in
section 4.8.4, for edge n, with the triple (E, sec, ns, frac, epoch) of its
``tod``. All spans
below are taken modulo 2^32 and read signed. With D = ``nom`` − X, the
stamp is invalid when D < 0 or D ≥ 2^29, or when ``horizon_valid`` is set
and ``horizon`` − X > 0. Otherwise let b be the highest i with
``seg[i].valid`` and ``seg[i].nom`` − X > 0. The age is

* A = (E − ``seg[b].tb``) + ⌊(``seg[b].nom`` − X) × ``seg[b].rho`` / 2^28⌋
  + ``latency`` + ``asym`` when such a change exists,
* A = ⌊D × ``rho`` / 2^28⌋ + ``latency`` + ``asym`` otherwise,

where E − ``seg[b].tb`` is taken from the low 32 bits. The product is
truncated to whole tb units. Together with the truncation of ρ, which is
less than 2^−28 of the span, the error stays below 3 tb units in the window.
With R = ns × 2^16 + frac − A, the stamp is

* sec − 1 and R + 10^9 × 2^16 when R < 0,
* sec + 1 and R − 10^9 × 2^16 when R ≥ 10^9 × 2^16,
* sec and R otherwise,

with ``ns`` = R / 2^16, ``frac`` = R mod 2^16 and the epoch of the triple.
The stamp number is the start record's number. The stamp is also invalid
when the product \|n\| × ``ui`` is 2^30 tb units (16.4 µs) or more, which
puts X outside the window whatever the other terms are, so a tag far from
``c_last`` cannot alias into the window through the 32-bit spans. The other
terms cannot alias it: ``t_last`` is taken within a few cycles of N, and an
offset that passes the coarse check stays below 2 µs.

4.8.2 Mapping
~~~~~~~~~~~~~

A start record is registered on arrival and enters the mapping pipeline in
the next cycle, where the tracker of its physical lane is sampled. Starts
always enter at once. Marker words are registered and queued (eight words),
and their tags enter one per cycle in lane order in every cycle without a
start. The pipeline has eight stages: tracker sample, count n, magnitude,
twenty-four partial products of 11 by 3 bits, two carry-save stages (five
levels, then two) and the two-stage final add. The product is truncated to
tb units. The magnitude is registered in twelve copies, one for each
unit-interval segment, and the unit interval in two, one for each magnitude
segment. The copies carry a keep attribute, because synthesis otherwise
merges them into one register whose bits each drive twelve products.
Products of 11 by 6 bits missed the clock by 31 ps in the whole design
(``make synth``), on the carry chain of one product, so the unit interval is
split into 3-bit segments and the first carry-save stage takes the longer
tree.

The position term is formed beside the mapping pipeline so that it arrives
with the mapped time. The start's position waits five cycles, and the
constant multiply is written as six shifted copies of p (2^22 + 2^20 − 2^15
− 2^12 + 2^2 + 1) and one constant for the two subtracted copies. These are
reduced in one carry-save stage of four levels and added in two stages of
16-bit segments over the 36-bit product.

4.8.3 Offset sets
~~~~~~~~~~~~~~~~~

A round is the sequence of tags of lanes 0 to 19 from words 0 to 4 in order,
or of FEC lanes 0 to 3 from the one word of a marker codeword.
Each mapped marker time is taken relative to lane 0 of its round, the running
minimum and the deepest marker depth are kept, and the status of the round
is the worst status of its tags. A tag is invalid when its tracker was not
acquired or its marker block had a parity error, and degraded when its
tracker was degraded. When lane 19 completes the round, each lane's offset
and coarse check are computed one lane per cycle, and the whole set then
replaces the one in force. A set of four FEC lanes clears entries 4 to 19. A round that is broken (a word missing or out of
order) gives no set. While a round's last lane is in progress, further marker
words wait in the queue.

The running minimum takes two cycles per lane, because a 32-bit compare and
the load of the 32-bit minimum do not fit one cycle at the slow corner. A
lower value is compared in its own cycle, held as a candidate and loaded in
the next cycle. A lane that arrives while a candidate is pending is compared
with the candidate. Lanes may therefore arrive in consecutive cycles, and the
minimum is settled two cycles after lane 19, before the walk reads it.

The coarse check of lane k passes when

  \|O_k − (d_max − d_k) × U\| ≤ 4 × ``ROUND_TB`` (51.2 ns),

where d_k is the depth carried by lane k's marker, d_max the deepest of the
round and U the unit of the depths, ``ROUND_TB`` (12.8 ns per block) in PCS
mode and 167772 tb units (2.56 ns per chunk) in RS-FEC mode. The tolerance
is the same time in both modes, 4 blocks or 20 chunks. The depths and the
offsets differ by the front end's latency spread of about 1.7 blocks (3.3
chunks in RS-FEC mode) and one unit of quantization, so legal skew stays
inside the tolerance. A start passes its depth check when its depth is
within 4 blocks of its lane's marker depth, or within 20 chunks in RS-FEC
mode. The product (d_max − d_k) × U is formed from three products of the
depth's bits 3:0, 7:4 and 9:8, and bits 9:8 are zero in PCS mode.

A clear event empties the set, discards the round in progress with its
queued marker words and tags in flight, and lasts until a complete new round
has been mapped. The clear events are a ``fault`` pulse, a change of
``aligned`` from the previous cycle, a ``restart`` pulse and any
``trk_reacq`` pulse. ``restart`` and ``fec_mode`` are registered together
before they reach the clear fanout, so a restart clears one cycle after its
pulse, in the cycle in which the unit takes the new mode. After reset
``aligned`` is taken as low, so a high ``aligned`` in the first cycle counts
as a change. A marker word that arrives in the cycle of a clear belongs to
the next round.

4.8.4 Timing
~~~~~~~~~~~~

The following table gives the cycles, relative to a start record received in
cycle s, at which each input is used.

=================================================== ================
Event                                               Cycle
=================================================== ================
Tracker state sampled                               s + 1
Offset set read                                     s + 9
History set used for the conversion                 s + 10
Stamp valid                                         s + 24
Clear events that make the stamp invalid            s to s + 23
=================================================== ================

The conversion takes 13 cycles. The history set is registered on entry, and
the first stage forms the six spans from X to ``nom``, to each ``seg[i].nom``
and to ``horizon`` in carry-save form, while the time base elapsed since each
change is added in parallel. The spans are added in the next two stages. The
window, horizon and change tests are sign and zero tests of the spans. They
take a stage of their own between the adds and the selection, because 32-bit
compares and the loads behind them did not fit one cycle at the slow corner
in this unit (section 4.8.3). ``mtsu_stamp_scale`` registers copies of the selected span
and rate, one for each segment of the other, forms 33 partial products of 11
by 3 bits, reduces them with the elapsed time, the latency and the asymmetry
in two carry-save stages (four levels each) and adds the result in two. The
last three stages are the wrap adds and the selection of the stamp.

Stamps therefore leave in start order, one per start record. A new offset set
is used by every start record received at least 64 cycles after the last
marker word of its round, plus one cycle for each start record received in
between, and by no start record received before that word.

4.8.5 Latency and asymmetry
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The applied ``latency`` and ``asym`` reset to zero. When ``port_cfg`` holds
values that differ from the last requested ones, ``zstep_req`` pulses in the
next cycle and the values become pending. They apply to every stamp converted
with a history set whose epoch first appeared on ``hist`` in or after the
cycle in which the new values were first present. Every stamp that uses new
values is therefore in a new epoch, and stamps within one epoch never
decrease. No drain of the pipeline is needed.

4.8.6 Status
~~~~~~~~~~~~

The following table gives the stamp status, checked from the top.

========== ==============================================================
Status     Condition
========== ==============================================================
invalid    Tracker not acquired, no set held, set invalid, coarse check
           of the lane failed, depth check failed, ``start.fault``, start
           outside the window of the history set or before its horizon
           (section 4.8.1), or a clear event while the start was in flight
degraded   Tracker degraded or set degraded
valid      Otherwise
========== ==============================================================

4.8.7 RS-FEC mode
~~~~~~~~~~~~~~~~~

With ``fec_mode`` high, a marker codeword gives one marker word with
``word`` 0, whose block x holds the tag, physical lane, ring depth in chunks
and parity mark of the marker chunk of FEC lane x. The four tags are mapped
as a round of four lanes, and the offset of FEC lane x is its mapped marker
time less the earliest of the four. The set replaces the one in force only
when all four are mapped, its status is the worst status of the trackers
that mapped it, and a marker chunk with a parity mark makes it invalid until
the next clean set replaces it. The coarse check uses chunk depths (section
4.8.3).

The decoder gives every start the tag, physical lane and ring depth of the
first chunk of its codeword on FEC lane 0, with ``lane`` 0 and the start's
codeword bit in ``pos``. The stamp is therefore the mapped time of that tag,
less the offset of FEC lane 0, plus the position term, and equals W(c) + p ×
B for codeword c (interface specification, section 10.6). ``start.fault``
is set by the decoder for an uncorrectable codeword, a codeword buffer
parity error or a deskew parity error in the tag's chunk, and makes the
stamp invalid. The other status rules of section 4.8.6 apply with FEC lanes
in place of PCS lanes.

The port sends a restart with every change of ``fec_mode``, and the unit
keeps no copy of the previous mode. The restart clears the set like a port
fault (section 4.8.3), and the stamps of starts in flight at the restart are
invalid.

4.8.8 Implementation results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives synthesis results for ASAP7 at the slow corner and
a 1.739 ns clock, with ideal clocks.

========================= ===============
Quantity                  Value
========================= ===============
Cells                     32,730
Area                      5,969 µm²
Worst setup slack         +57 ps
Register to register      +157 ps
Worst hold slack (fast)   +22 ps
========================= ===============

The figures come from the ``make synth-units`` run of this unit on the
revision with the RS-FEC mode and the shared reduction module. The worst
path runs from a clear input (``trk_reacq``), taken half a cycle late at the
unit's boundary, through the clear fanout to the walk counter of the offset
sets. A run before the reduction module was shared gave +138 ps on every
path, with the mode select of the depth products in the offset walk as the
worst. The final adds of the two multiplies take 16-bit segments (section
4.8), because with 24-bit segments the unit alone met the clock by 69 ps but
the same adders missed it by up to 29 ps in the default build.

4.8.9 Unit test
~~~~~~~~~~~~~~~

``dv/unit/tb_stamp.sv`` drives four lane clocks at +87 ppm with known phases,
an exact tracker model on the N scale, 20 PCS lanes with random skew up to 64
blocks and a time-of-day model with steps. Its own model of the history set,
written from section 3.11, drives ``hist`` two cycles behind ``tod``, and
pending latency and asymmetry values go to an epoch when it first appears on
``hist`` (section 4.8.5). The
applied rate changes by random amounts up to the largest rate limit, once
early on and then at random edges and in bursts of five to eight changes.
The testbench computes every expected stamp in real arithmetic from the
interface specification (section 7.5), integrating the applied rate edge by
edge, takes the status from section 7.6 and compares the stamp within 131 tb
units (2 ps).
It covers a start in the first cycle after each reset, a core reset in
mid-traffic, latency and asymmetry changes under heavy traffic, time steps
between start and conversion, a seconds rollover with borrow and, with a
negative latency, with carry, latency and asymmetry both at the top of their
range with borrow and both at the bottom with carry, latency writes zero to
five cycles after a step, so that the epoch of the step reaches ``hist``
before, in and after the cycle of the write, a degraded and an unacquired tracker, every
clear event, a marker parity error, a failed coarse check, a failed depth
check, a start fault, a negative count, two marker rounds in a row and a
second lane assignment. Another core reset ends as a marker round falls due,
so that the round's first word arrives in the first cycle after the release
with a start soon behind it, and the set of that round must come into force
and give valid stamps. Starts are also moved, through the tracker estimate,
to within two cycles of a change of rate, of the converting edge and of the
start of the window, and far ahead of the converting edge. The largest
error was 5 tb units (76 fs), over seeds 1 to 6 in Verilator from a random
initial state and seeds 1 to 3 in the four-state simulator.

The testbench then drains its queues and switches the port to RS-FEC mode.
Four FEC lanes sit on a random assignment to the physical lanes with random
skew up to 64 blocks, and every tenth codeword is a marker codeword. Ring
depths count chunks with a spread of up to seven chunks. Starts fall at
random codeword bits 0 to 5279 in stream order, and the expected stamp is
W(c) + p × B (interface specification, section 10.6). The testbench adds
starts at the first and the last codeword bit, a start fault, a start depth
25 chunks off, a marker chunk parity error on a random FEC lane, after which
stamps are invalid until the next clean set, a degraded tracker on another
FEC lane and a time step. It then switches back to PCS mode. Every mode
change comes with a restart pulse, and each mode also has a restart with the
mode kept and starts in flight, as on a change of the marker interval. Both
mode changes and both restarts must clear the set one cycle after the pulse,
and the offset outputs must read zero whenever no set is held. The largest
error in RS-FEC mode was 4 tb units over seeds 1 to 6 in both simulators. Seed 6 in the four-state simulator fails the PCS
part's demand for a stamp made invalid by the coarse check alone, as it did
before the RS-FEC mode was added. The stamps of the PCS part, seed 1, were identical
in every bit to those of the revision before the RS-FEC mode in both
simulators. The test runs at seeds 1 to 3 in the unit list.

4.9 Frame output
----------------

``mtsu_frame_out`` stores each frame from the decoder in a frame buffer,
checks its FCS, pairs it with its stamp and sends it on the port's 256-bit
AXI4-Stream. It has four parts. The writer (``mtsu_frame_writer``) realigns
frame bytes to beat boundaries and writes them to the frame buffer. The frame
check (``mtsu_frame_fcs``) computes the CRC-32 of the beats as they are written
and delays every end record by its latency. The committer
(``mtsu_frame_commit``) pairs end records with stamps by start number and
writes descriptors. The reader (``mtsu_frame_reader``) fetches descriptors and
frame beats and drives the stream at up to one beat per cycle.

4.9.1 Ports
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
fcs_err       out    logic            The committed frame failed its FCS check
============= ====== ================ ==============================================

4.9.2 Writer
~~~~~~~~~~~~

The first byte of every frame is placed at byte 0 of its first beat. A frame's
data begin at the block after ``sof_blk``, which may be in the next word. Each
word adds up to four 8-byte lanes to the open frame (its data blocks and the
bytes of its terminate block), and a word that ends one frame and starts the
next also hands up to three lanes to the new frame. The writer packs these
lanes behind the lanes already held and emits a beat whenever four lanes are
full, and the partial last beat at the frame's end. The lanes of a word are
taken from a copy padded with zeros to eight lanes by a three-bit index that
wraps, so the select never passes the end of the word. Beats beyond the last
byte are don't-care and are masked by ``tkeep``.

The writer splits a word that carries both an ``eof`` and a ``sof`` by block
index. Data blocks below ``eof_blk`` belong to the old frame and data blocks
above ``sof_blk`` to the new one. The assertion ``a_word_order`` checks that
no block can fall in both ranges. Either ``eof_blk`` is below ``sof_blk``, or
the two are equal with ``eof_err`` set and ``eof_bytes`` zero. The second
form is a start block that arrives while a frame is open, whose terminate
was lost to bit errors or a lane slip. That start block ends the old frame
with an error and carries no bytes of it, so the split stays exact.

A word can complete two beats at a frame's end, but the frame buffer takes one
write per cycle, so beats pass through a write queue of four entries. The end
of every frame also takes one queue entry, either with its last beat or on its
own. An entry that leaves the queue is registered and written to the frame
buffer in the next cycle, so every RAM input comes from a flop. The same
register hands the beat and every end entry (publish, drop, truncation end or
cancel) to the frame check, with the end record and its publish flag as the
tag.

The end record of a published frame is written to the end record queue when
its check result leaves the frame check, ``FCS_LATENCY`` cycles after its end
entry, so a descriptor never points at a beat that is not yet written. Every
other end entry passes the same delay, which keeps all records in start order
at the committer. The end pointer moves with the end record write, and the
resolved number with every result of the check. The record's ``fcs`` bit is
set when the check fails or the frame was truncated, and ``err`` is set with
it.

The frame buffer is a ring of ``CFG.frame_words`` words of 256 data bits and
8 even-parity bits, one for each 32-bit lane. The writer allocates a word when
a beat enters the queue. The reader releases a word when it issues the read
of that word. The buffer and descriptor occupancies are formed for every
outcome of a word from registers, and the drop decision only selects one.
The buffer outcomes carry a keep attribute, because synthesis otherwise
shares one adder among them and places the decision on its operand.

The beat decision starts from registers as well. The segment register holds
the beat candidates of its word for each of the four fill levels, and a copy
of the fill register selects them. The copy carries a keep attribute and
drives only this select, because the fill register itself steers the lane
window with a fan-out of about 250. Whether one and two more beats fit under
the frame's limit is also held in registers beside the beat count.

4.9.3 Drops, truncation and cancels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame is dropped whole when one of the following occurs:

* a beat of the frame does not fit in the frame buffer,
* the write queue cannot take the beats of a word and still hold one entry
  for the frame's end,
* at the frame's end, ``CFG.desc_depth`` descriptors are already reserved.

A descriptor is reserved at a frame's end and released when the reader
fetches it. The reservation counts the published records inside the frame
check as well as those waiting for their stamps, so a frame that the writer
publishes always finds a descriptor slot, and an assertion checks that no
descriptor or end record write ever finds the queue full. On a drop the allocation pointer returns to the frame's first
word, the rest of the frame is discarded up to its end, ``drop`` pulses once
and the frame's stamp is discarded. A frame longer than the frame buffer is
always dropped.

A frame longer than its limit is truncated to exactly that many bytes and
carries err and trunc. The rest of it is discarded up to its end. The limit
is ``max_len`` taken at the frame's start, and a value below 64 is taken as
64. A frame that ends with ``eof_cancel`` is discarded without a drop count,
because the decoder counts cancels, and its stamp is discarded. A frame that
ends with no data bytes is treated in the same way.

4.9.4 Committer
~~~~~~~~~~~~~~~

Stamps wait in a 32-entry FIFO, which covers the write queue and the check's
delay when every word starts a frame. Every frame resolves in start order, either
as an end record in the end record queue or as a discard. The stamp FIFO and
the end record fetch FIFO (``mtsu_fifo_reg``) hold their head entry in a
register, so the compare starts at flops. The committer
compares the stamp at the head of the FIFO with the oldest end record that has
no stamp yet:

* equal numbers commit the frame with that stamp,
* a stamp older than the record, or older than every unresolved frame when no
  record waits, belongs to a discarded frame and is dropped,
* a stamp ahead of the record pulses ``resync`` and commits the frame with
  zero time fields and status invalid, and the stamp stays for the next frame.

A committed record with ``fcs`` keeps its stamp fields and gets status invalid
(0), and ``fcs_err`` pulses with ``frame``. ``frame_err`` pulses for it as well,
because its ``err`` is set.

Start numbers are compared as signed 16-bit differences. The upper byte of a
difference is formed for both borrows of the lower byte at once. A stamp
ahead of its frame cannot occur with a correct decoder and stamp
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

4.9.5 Frame check
~~~~~~~~~~~~~~~~~

``mtsu_frame_fcs`` checks the CRC-32 of each frame from the beats that the
writer stores. The following table lists its ports. ``tag_t`` is a type
parameter carried unchanged from a frame's end to its result.

============= ====== ======================= ==================================================
Port          Dir    Type                    Meaning
============= ====== ======================= ==================================================
clk           in     logic                   Core clock
rst_n         in     logic                   Core reset, active low
beat_valid    in     logic                   A beat of the current frame is stored
beat_data     in     [AXIS_DATA_W-1:0]       The beat, frame byte 32b + j at bits 8j+7:8j
end_valid     in     logic                   The current frame ends in this cycle
end_bytes     in     [FCS_BYTES_W-1:0]       Bytes of the frame in this cycle's beat
end_tag       in     tag_t                   Record of the frame that ends
done_valid    out    logic                   Result of one frame
done_tag      out    tag_t                   The ``end_tag`` of that frame
done_fail     out    logic                   The frame failed its check
============= ====== ======================= ==================================================

A beat without ``end_valid`` holds 32 bytes of the current frame. With
``end_valid``, ``end_bytes`` gives the bytes of the frame in the beat (1 to
32, the low bytes), or is 0 when ``beat_valid`` is low and the frame's last
beat was already full. The first beat after an end, or after reset, opens
the next frame. ``done_valid`` pulses exactly ``FCS_LATENCY`` cycles after
each ``end_valid``, in order, and may pulse in every cycle. ``done_fail`` is
set when the frame holds fewer than 5 bytes or when the reflected CRC-32
(polynomial ``FCS_POLY``, initial value ``FCS_INIT``) of all its bytes, its
FCS included, is not ``FCS_RESIDUE``. ``rst_n`` clears the results in flight
and the open frame.

The following table gives the pipeline. Each stage is one register, and the
inputs are taken from flops in the first.

===== ===================================================================
Stage Operation
===== ===================================================================
1     Input register
2     A partial last beat of n bytes is shifted to the top of the beat
      (bytes 32 - n to 31), with zeros below
3     Data term: the 32-bit CRC of the 256-bit beat from a zero state
4     Frame state: a full beat advances the state by 256 bits and adds its
      term, an end hands the state before its beat and the term onward
5     State advanced by 8 and 16 bits, as set in n
6     State advanced by 32 and 64 bits, as set in n
7     State advanced by 128 and 256 bits, as set in n, compared with
      ``FCS_RESIDUE`` xor the term, and the short-frame rule applied
===== ===================================================================

Leading zeros from a zero state add nothing to the CRC, so the shift in
stage 2 leaves the data term of a partial beat equal to that of its bytes.
Only the state term of stage 4 closes the loop within one cycle. An end with
n = 0 shifts the whole beat out, so its term is zero and the result is the
state as it stands, as needed when the frame's last beat was already full.
The matrices of the 256-bit term and of each power-of-two step are built at
elaboration by running the bit-serial register on unit vectors. The frame
state, the stage valid bits and the short-frame flags are reset, and the
data stages load only with a valid beat or end.

4.9.6 Reader and TUSER
~~~~~~~~~~~~~~~~~~~~~~

The reader prefetches up to four descriptors and keeps up to four beats in an
output FIFO, counting reads in flight, so the one-cycle RAM latency costs no
throughput. The output FIFO holds its head entry in a register, so
``tvalid``, ``tdata``, ``tkeep`` and ``tuser`` all come straight from flops,
and ``tvalid`` is low while ``rst_n`` is low. The head register has no reset,
so ``tlast`` is its flop gated by ``tvalid``, which keeps it low and known
whenever ``tvalid`` is low. A beat that
reaches an empty output FIFO is presented in the next cycle, as from a
first-word-fall-through FIFO. ``tvalid`` and the beat stay unchanged until
``tready`` is high.
``tkeep`` has all 32 bits set except on a partial last beat, where it has the
low ``len mod 32`` bits set. The following table gives the TUSER fields.

========== ====== ============================================================
Field      Beat   Value
========== ====== ============================================================
sec        first  Stamp seconds
ns         first  Stamp nanoseconds
frac       first  Stamp fraction of a nanosecond
epoch      first  Time-of-day epoch of the stamp
status     first  Stamp status (invalid, degraded, valid), invalid with ``fcs``
err        last   Decode error, decoder parity error, truncation, FCS failure or
                  buffer parity
trunc      last   Frame truncated at its limit
fcs        last   Frame failed its FCS check or was truncated
rsvd       all    Zero
========== ====== ============================================================

Fields are zero on the beats where they are not listed, and a one-beat frame
carries both sets. Every beat is checked against its parity as it is read. A
failure pulses ``perr`` once for that beat and sets err on the frame's last
beat. It does not pulse ``frame_err``, which is counted at commit.

4.9.7 Storage
~~~~~~~~~~~~~

The following table lists the storage, with widths for the default build.

================= ======================= ======= =================================
Store             Depth                   Width   Kind
================= ======================= ======= =================================
Frame buffer      ``CFG.frame_words``     264     ``mtsu_ram_1r1w``
End record queue  ``CFG.desc_depth``      51      ``mtsu_ram_1r1w``
End record fetch  4                       51      ``mtsu_fifo_reg``
Descriptor queue  ``CFG.desc_depth``      147     ``mtsu_ram_1r1w``
Frame check tags  7                       52      flops
Write queue       4                       319     flops
Stamp FIFO        32                      128     ``mtsu_fifo_reg``
Descriptor fetch  4                       147     ``mtsu_fifo``
Output FIFO       4                       417     ``mtsu_fifo_reg``
================= ======================= ======= =================================

``mtsu_fifo_reg`` keeps DEPTH - 1 entries behind its head register (31 in the
stamp FIFO). Both FIFOs read their entries through a copy padded with zeros
to a power of two, so a depth that is not one never lets the read pointer
select past the last entry.

4.9.8 Rates
~~~~~~~~~~~

A 64-byte frame takes two beats, so back-to-back 64-byte frames at line rate
use 52 % of the output cycles and are all delivered with ``tready`` low one
cycle in four. Frames of 65 and 66 bytes take three beats and need about
76 % of the cycles at line rate, so under the same backpressure the buffer
slowly fills and some of them are dropped and counted. Every delivered frame
keeps its own stamp.

4.9.9 Reset
~~~~~~~~~~~

``rst_n`` clears all pointers, counters, queues and the frame check.
``tvalid`` is low while the reset is asserted, frames in flight are lost
without a count, and a word in the first cycle after release is accepted. Start numbers are expected to
restart from zero, as the decoder shares the reset.

4.9.10 Verification
~~~~~~~~~~~~~~~~~~~

The unit testbench drives decoder words and stamps directly and checks every
byte, ``tkeep``, ``tlast``, TUSER and the event counts against its own model
of the expected frames. Every frame of 5 bytes or more ends with its FCS,
computed by a bit-serial CRC-32 in the testbench, and the expected ``fcs``,
``err`` and status follow from that CRC over the delivered bytes, the length
and truncation. Delivered frames are matched to expected frames by
stamp, and the frames skipped over must equal the ``drop`` count. The
following table lists the scenarios. Each runs in both simulators with the
default build and with a 300-word buffer and 100-entry descriptor queue.

=========================== =====================================================
Scenario                    Checks
=========================== =====================================================
64-byte line rate           4,000 frames, ``tready`` low one cycle in four, no drop
65-byte line rate           15,000 frames, same backpressure, drops counted
FCS sweep                   Every length from 1 to 300 bytes, every third FCS bad
Random length               1 to 2,000 bytes, cancels, decode and parity
                            errors, 12 % bad FCS
Truncation                  Limit 700, lengths around the limit
Parity flips                Random bit flips in the buffer under traffic
Directed parity             One data and one parity flip, exact ``perr`` count
Start inside a frame        Start blocks that end the open frame with an error
                            and no bytes, at every block of a word, with
                            cancels, bad FCS and a limit of 300 bytes
Overload                    Stalled output at full input rate
Resync                      One stamp withheld, one ``resync``
Reset in traffic            Reset mid-frame, a start in the first cycle after it
=========================== =====================================================

The unit alone, with the frame check, has been synthesized at the slow
corner (``make synth-units``). Under ideal clocks with wire loads by fan-out,
every path between its registers meets the clock by 142 ps or more, the
worst being the byte shift of the frame check, and the layout estimate of
synthesis gives +110 ps. The worst path of all starts at the decoder word
input, which the unit constraints take to arrive half a cycle late, and meets
the clock by 9 ps. Hold at the fast corner is met by 16 ps. The whole design
has not been synthesized with the frame check, and layout has not been run.

4.10 Time-of-day counter
------------------------

``mtsu_tod`` holds the time base and the time of day, applies steps and
drives the PPS output. One instance serves the block.

The following table lists the ports.

============== ========= =====================================================
Port           Direction Meaning
============== ========= =====================================================
``tod_cfg``    in        Rate word, nominal rate, rate limit and PPS settings
``step_valid`` in        One-cycle step request
``step``       in        Step size (sign, seconds, nanoseconds below 10^9)
``zstep_req``  in        One-cycle request for an epoch change alone
``tod``        out       Time base, seconds, nanoseconds, fraction and epoch
``rate``       out       Applied rate word
``pps_out``    out       PPS output
``pps_code``   out       Delay-line code for the current pulse
============== ========= =====================================================

Counting
~~~~~~~~

Every cycle the applied rate word is added to a 40-bit fraction shared by the
time base and the time of day, since a step never changes the fraction. The
integer part of each increment then goes to the time base E (48 integer
bits) and to an unstepped time of day, which rolls over at 10^9 ns into its
seconds. All adds are split into segments of at most 24 bits, each taking the
carry of the one below a cycle later, and the segments are realigned before
use. The rollover compares only the low 15 bits of the nanoseconds, gated by
a flag that the high segment equals the top of the second. This flag may lag
by two cycles because the low segment then needs thousands of cycles to reach
the rollover point.

The applied rate word is ``tod_cfg.rate`` clamped to ``tod_cfg.nominal`` ±
``tod_cfg.rate_limit``. It is visible on ``rate`` five cycles after
``tod_cfg`` changes. The nominal value less the limit must be positive.
``rate`` leads the published bus by 28 cycles: the rate visible in cycle c is
the difference between the time base published in cycle c + 28 and the one
published in cycle c + 27. A change of ``tod_cfg`` at edge w therefore
first shows in R(w + 32) as defined in interface specification section
7.1. The register block changes all three rate fields on the edge of the
write, so that latency holds for each of them. It is kept fixed rather
than short, because the published bus shows values counted 28 cycles
earlier, and a rate taken sooner would need the PPS lead and the segmented
adds to be given up.

Steps
~~~~~

The time of day is the unstepped time plus an offset in seconds and
nanoseconds. A step is turned into a new offset by a sequencer that adds it
with a carry at 10^9. A negative step adds 10^9 − ns and the complement of
the seconds, so both signs share one path. The new offset and the epoch
increment apply together between two samples, so every published value
belongs wholly to one epoch, and ``tod.epoch`` advances by exactly one per
applied step. The step sequencer holds a step until the PPS logic has the
ticks of the new time, and the latencies are given under PPS output below.

A ``zstep_req`` applies the unchanged offset and advances the epoch only. A
``zstep_req`` that arrives while a step is pending or being computed is
merged into that step. Requests in one cycle share one step. A second
``step_valid`` must not arrive before the new epoch of the first is
published.

Published bus
~~~~~~~~~~~~~

``tod.tb`` is the upper 64 bits of E (48 integer bits and 16 fraction bits),
``tod.frac`` the top 16 bits of the fraction, and ``tod.sec``, ``tod.ns``
and ``tod.epoch`` belong to the same sample. Within an epoch the time of day
equals the time base plus the sum of the applied steps, exactly, and
``tod.frac`` equals the fraction bits of ``tod.tb``. The value visible in the
cycle after core edge n is E(n) and ToD(n). The bus is delayed 16 cycles
after the last add so that the PPS logic sees every value ahead of its
publication.

The parameter ``NS_RESET`` sets the reset value of the unstepped nanoseconds
(0 in the block). The unit testbench sets it near 10^9 to reach the rollover.

PPS output
~~~~~~~~~~

Ticks fall at nanosecond values that are multiples of ``tod_cfg.period``,
which must divide 10^9. ``pps_out`` rises at the edge n for which
ToD(n) < tick ≤ ToD(n) + R(n), R(n) being the applied rate. Because the
fraction is shared, this is E(n) < t ≤ E(n + 1) for the tick's time-base
value t = E(n) + tick − ToD(n), and ``mtsu_tod_pps`` compares the time base
only. It is high in the cycle in which ToD(n) is published. In that cycle
``pps_code`` is

   min(255, floor(((tick − ns(n)) · 2^16 − frac(n)) / ``delay_step``))

with ns(n) and frac(n) the published nanoseconds and 16-bit fraction, and it
holds until the next rise. ``pps_out`` falls at the edge m for which
E(m) < t + w ≤ E(m + 1), so a step during the pulse does not change its
width. A tick that comes while the pulse is high gives no rise. The width w
and the delay step are taken once, in the cycle in which the tick is
detected on the early time, 13 cycles before the rise, so a pulse never
mixes two widths. The width must be at least 20 ns, which keeps the fall
target ready before the first sample that can reach it.

Ticks are held as the 32 low integer bits of E (modulo 2^32). Within an epoch
the ticks are t, t + P, t + 2P and so on, so a grid register holds the next
one and moves on by its own period P whenever the time base reaches it. Two
grids are kept, each with the period of the search that loaded it. Every sample of the early time is tagged with the grid of its
offset and fires only on that grid, so the edge before a step still sees
the ticks of the old time, and the first stepped sample sees the new ones.
The grid compare takes two stages (low and high halves). A rewritten grid
is not used for two cycles, and a rise needs both samples of a pair to have
seen the same tick value.

A grid is found by a search from one sample of the early time. Its next
tick lies the period less the remainder of the sample's nanoseconds (modulo
the period) past the sample's time base, and the remainder comes from a
restoring division, one bit per cycle over 30 cycles. The search takes
``tod_cfg.period`` once, in its first cycle, and always loads the grid that
is not in use. For a step the sample is taken in the cycle of
``step_valid`` and moved by the step's nanoseconds. A negative step
subtracts them from the sample plus 10^9, so the moved value lies in
[0, 2 × 10^9) and needs no wrap into the second, because the period divides
10^9 (the seconds do not matter for the same reason). The divider then
takes 31 bits, and the first of them is loaded in the cycle of the take,
which keeps the 31-bit add out of the divider's own stage. The loaded grid
catches up on its own by at most one period before the first stepped
sample arrives. The step sequencer waits in ``STP_WAIT`` until the grid is
loaded, so every step requested on ``step_valid`` applies at the same
latency.

A search also starts whenever ``tod_cfg.period`` differs from the period of
the last search, and at the release of the reset, where the period of the
last search resets to zero. Such a search leaves the time of day alone. Its
grid is switched in through the same sample flag as a stepped offset, in
the cycle in which a step would be applied, so a period change lands 58
edges after the edge that samples it. A step takes over a search that is
not for a step at once, with the period in force at its request, so the
step latency holds from the release of the reset on. Until the pipeline
has filled, the search uses the reset values (``NS_RESET`` at time base
zero), which are a true sample of the first epoch. A period change waits
while a step is in progress, until the first stepped sample has been seen,
so that its sample carries the new offset. The rules that follow for the
register port are given in section 7.4.3 of the interface specification.

The following table lists the latencies of a step in core edges, counted
from the edge that samples ``step_valid`` (or ``zstep_req``) to the edge
after which the new epoch is published.

=============================== ======
Request                         Edges
=============================== ======
``step_valid``, either sign     58
``zstep_req`` alone             24
=============================== ======

The register block holds STEP_CTRL.BUSY for 64 cycles, which covers the
latency. The delay-line code comes from a shift-and-subtract division over
nine cycles, which the 16-cycle lead covers.

Verification
~~~~~~~~~~~~

The unit testbench checks, every cycle, the relation between time of day,
time base and steps, the fraction, the nanosecond range, monotonic time
within an epoch, every PPS rise against a tick and its code, and every pulse
width. It also checks every time-base increment against ``rate`` 28 cycles
earlier. It runs the rate clamp at both limits, the unstepped and the stepped
rollover, positive and negative steps with carry and borrow, zero steps alone
and merged, random steps, and a core reset in mid-run. The PPS reference is
computed in the testbench from each pair of published values: a tick in
(ToD(n), ToD(n) + E(n + 1) − E(n)] expects a rise at n unless the pulse is
high, and the fall is expected at the edge before the tick's time base plus
the width. Steps of both signs, with and without a carry into the seconds,
are aimed to land 1, 50, 150 and 250 cycles before a tick of the new time,
and further steps jump over ticks, land on a tick and go back over a tick
during a pulse. Two period changes are each followed by an aimed step.
Every step request is checked to land 58 edges later. The PPS reference
keeps the period and width in force from the rules of the interface
specification, section 7.4, and not from the design.

Four directed cases run apart. A step in the fourth cycle after the
release and a second one 64 cycles later must both land 58 edges after
their request and leave the ticks on the period. A period change alone and
one during a step's search are each aimed so that a tick of the new period
falls on the first edge of its landing and a tick of the old period on the
last edge before it. A width change 13 cycles before a rise must give a
pulse of one of the two widths, the one that the rule gives.

4.11 Registers, counters and interrupts
---------------------------------------

``mtsu_regs`` holds the AXI4-Lite slave (``mtsu_axil_slave``), the global
page and one page per port (``mtsu_regs_port``). The global page is decoded
by two units on disjoint words: ``mtsu_regs_global`` holds the block, time
and step registers, and ``mtsu_regs_ref`` holds REF_IRQ_STATUS,
REF_IRQ_MASK and the reference capture and servo registers of interface
specification section 5.9. Their read data are ORed, because an unselected
unit returns zero. The register map and the outcome of requests that meet
on one register are given in the interface specification, section 5.

Each MARKER_n entry decodes its own word and merges the write strobes with
its own value, so a write of the table passes neither the table's read
multiplexer nor the decode of the other global registers.

The following table lists the ports of ``mtsu_regs`` beyond the bus, the
configuration structs and the port status.

================== ========= =====================================================
Port               Direction Meaning
================== ========= =====================================================
``step_valid``     out       One-cycle step request to the time-of-day counter
``step``           out       Step size, from STEP_* or from the servo
``sw_step``        out       One-cycle pulse with ``step_valid`` of a software step
``ref_cfg``        out       ``ref_cfg_t``, REF_CTRL, PPS_* and MBX_CTRL
``cal_start``      out       One-cycle pulse, REF_CTRL.CAL_START written with one
``cal_abort``      out       One-cycle pulse, CAL_ABORT written with one and
                             CAL_START with zero
``mbx``            out       ``mbx_req_t``, commit pulse with offset and number
``servo_cfg``      out       ``servo_cfg_t``, SERVO_CTRL to SERVO_HOLDOVER
``servo_step_req`` in        Servo step waiting
``servo_step``     in        Servo step size, constant while requested
``servo_step_ack`` out       One-cycle pulse with ``step_valid`` of a servo step
``servo_rate``     in        Rate word of the servo
``ref_stat``       in        ``ref_stat_t``, for REF_STATUS, PPS_OFS and PPS_TB
``ref_evt``        in        ``ref_evt_t``, counted and raised as interrupts
``servo_stat``     in        ``servo_stat_t``, for SERVO_STATUS, OFS, FREQ and ADJ
``servo_evt``      in        ``servo_evt_t``, counted and raised as interrupts
================== ========= =====================================================

Bus slave
~~~~~~~~~

The write address and write data wait in two-entry FIFOs. A write takes
effect in the cycle in which both FIFO heads are valid and the response path
has room, which is the cycle after the later handshake when BREADY keeps up.
BVALID and BRESP are registers. A response that finds them stalled waits in
one skid register, so two responses can be held and a third write waits.

A read samples its register in the cycle after the AR handshake, the page
registers the value at the next edge, and the response register loads it at
the edge after that, so RVALID rises three cycles after the handshake.
RVALID, RDATA and RRESP are registers with a four-entry FIFO behind them.
ARREADY is high while the reads in the pipeline plus those held in the
response register and FIFO number fewer than five, so the pipeline never
stalls and one read per cycle is taken while RREADY is high.

AWREADY, WREADY and ARREADY are each a room register ANDed with ``rst_n``.
The room registers are loaded with the buffer levels that will hold after
the transfers of the current cycle, so no count or compare lies between a
register and a ready output. They are set in reset, when the buffers are
empty, and the reset gate alone keeps the ports closed until the release.
This keeps the first access after reset in the first cycle, because a
register cleared by the synchronized reset could not rise before the
second cycle.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

Event pulses are registered before they count, so a read whose AR handshake
is in the cycle of an event returns the value before it. Counters are kept as
two 16-bit halves. The carry into the high half is armed in the event that
leaves the low half at 0xFFFE, so both halves step on the same edge and a
read never sees a half-updated count. The registered event sets its status
bit at the next edge, and ``irq`` is registered from the OR of both masked
status registers, so an enabled event in cycle e raises ``irq`` from cycle
e + 3. A set and a clear in one cycle leave the bit set.

Each port page counts the fields of its ``port_evt_t`` in one
``mtsu_count_bank``, and six of them also set the port's bits of IRQ_STATUS.
``blk_err`` carries up to four error blocks per cycle, so BLK_ERR_CNT is a
32-bit accumulator of its own outside the bank. Its count is registered like
the other events before it is added, so a read sees the same exact value and
the same timing. The following table gives the counter and the interrupt
source of every field.

================= =============== ===============
Field             Counter         Source
================= =============== ===============
``mismatch``      MISMATCH_i
``gray_jump``     GRAY_JUMP_l     GRAY (any lane)
``port_fault``    FAULT_CNT       FAULT
``blk_err``       BLK_ERR_CNT
``frame``         FRAME_CNT
``frame_err``     FRAME_ERR_CNT
``drop``          DROP_CNT        DROP
``cancel``        CANCEL_CNT
``trunc``         TRUNC_CNT
``resync``        RESYNC_CNT      RESYNC
``perr``          PERR_CNT        PERR
``stamp_invalid`` STAMP_INV_CNT
``fcs_err``       FCS_ERR_CNT     FCS
================= =============== ===============

SERVO_STEP_CNT and the SERVO_STEP interrupt count ``servo_step_ack``, the
servo steps that were issued. ``servo_evt.step`` and ``servo_evt.kind`` are
not used by the register block.

RC registers
~~~~~~~~~~~~

A read of an RC low word returns the low word of its status in the sample
cycle and loads the high word of the same cycle into a capture register,
which the following high-word register returns. Five capture registers
serve SERVO_OFS, SERVO_FREQ, SERVO_ADJ, PPS_OFS and PPS_TB.

Pulses toward the reference capture unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cal_start`` and ``cal_abort`` are registered and pulse in the cycle after
the REF_CTRL write takes effect. A write with both bits set starts a
calibration and gives no ``cal_abort``. Writes of CAL_LOG2 are held to 8 to
16 before they are stored.

``mbx.commit`` is high in the cycle in which a write of MBX_SEQ takes
effect, whatever its strobes. ``mbx.offset`` carries MBX_OFS_HI and
MBX_OFS_LO as they stand in that cycle, which hold every earlier write,
because one write takes effect per cycle. ``mbx.seq`` carries the value
being written. The commit path is combinational from the write port to the
reference capture unit, which registers it.

Steps and rate
~~~~~~~~~~~~~~

One step register serves software and the servo. A software ISSUE is
accepted when BUSY is clear and loads the register from STEP_* and NEG. A
servo request is granted in a cycle in which BUSY is clear and no software
ISSUE takes effect, and loads the register from ``servo_step``. Either
raises ``step_valid`` at the next edge, together with ``sw_step`` or
``servo_step_ack``, and loads the 32-cycle BUSY counter. A servo request
therefore waits while BUSY is set, loses a tie to a software step and is
then dropped by the servo on ``sw_step``. The time-of-day counter merges a
step with a port's zero-size step of the same cycle.

The rate word toward the time-of-day counter is registered from
``servo_rate`` while SERVO_CTRL.EN is set and from RATE_HI and RATE_LO
otherwise. It follows ``servo_rate`` one cycle later. A RATE_HI write is
taken from the write port in the cycle in which it takes effect, so the word
changes on the same edge as RATE_HI itself and as the nominal rate and rate
limit outputs, and the three registers share the latency of interface
specification section 7.1. A servo rate therefore reaches R(n) 33 edges
after ``servo_rate`` changes. RATE writes under the servo are stored and
read back.

Verification
~~~~~~~~~~~~

The unit testbench (``tb_regs``) holds a model of the register map typed
from the interface specification. It checks every reset value, the
configuration outputs in reset and after traffic, an access in the first
cycle after each reset, random reads and writes with random strobes, gaps
and response stalls, counters against random event pulses, live and RC
status reads, and a reset in mid-traffic. Directed cases cover an event and
a read of its counter in one cycle (DROP_CNT and FCS_ERR_CNT), the counter
carry, FCS_ERR_CNT under back-to-back pulses, the interrupt latency and W1C
of both status registers, the FCS source of each port as the only enabled
source, the snapshot, the step request and BUSY,
CAL_LOG2 clamping, the calibration pulses and write-only bits, the mailbox
commit cycle and offset with an offset write queued behind it, the rate
under the servo, and the step arbitration: a servo step alone, ISSUE refused
in a servo step's BUSY, a servo step waiting for BUSY, and a software step
winning a tie with a waiting servo step when BUSY is clear and in the first
free cycle.

4.12 Reference capture
----------------------

``mtsu_ref_capture`` turns PPS pulses and host mailbox commits into offset
samples for the servo. A PPS edge is sampled on both clock edges, and the
time-to-digital code both selects the sample that was taken far from the
transition and refines the edge to a fraction of a cycle. The unit validates
each pulse against an anchor on the time base, converts an accepted pulse to
an offset modulo the reference period, and calibrates the code table by code
density. One instance serves the block.

The unit is split by job. ``mtsu_ref_edge`` holds the synchronizers and the
time-base history, ``mtsu_ref_stamp`` computes the captured instant,
``mtsu_ref_cal`` keeps the histogram and the code table, ``mtsu_ref_valid``
runs the candidate and anchor logic with ``mtsu_ref_deadline`` and
``mtsu_ref_window`` as its compare pipelines, ``mtsu_ref_convert`` forms the
offset and ``mtsu_ref_mbx`` checks mailbox commits. The falling-edge sampler
is the wrapper ``mtsu_sync_neg``.

4.12.1 Ports
~~~~~~~~~~~~

The following table lists the ports. Event outputs pulse for one cycle.

================= ====== ================== ============================================
Port              Dir    Type               Meaning
================= ====== ================== ============================================
clk               in     logic              Core clock
rst_n             in     logic              Core reset, active low
pps_in            in     logic              PPS input, asynchronous
pps_code_in       in     [CODE_W-1:0]       Time-to-digital code of the last rising edge
ref_cfg           in     ref_cfg_t          Reference settings (section 5.9 of the
                                            interface specification)
period            in     [NS_W-1:0]         Reference period in ns
cal_start         in     logic              Start or restart a calibration
cal_abort         in     logic              End a calibration, keep the table
mbx               in     mbx_req_t          Mailbox commit with offset and number
tod               in     tod_t              Time-of-day bus
rate_tb           in     [RATE_W-1:0]       R(n) in the cycle in which ``tod`` shows edge n
pps_smp_valid     out    logic              PPS sample waiting
pps_smp           out    ref_sample_t       Offset and captured instant C
pps_smp_ready     in     logic              Servo takes the PPS sample
mbx_smp_valid     out    logic              Mailbox sample waiting
mbx_smp           out    ref_sample_t       Committed offset and time base of the commit
mbx_smp_ready     in     logic              Servo takes the mailbox sample
stat              out    ref_stat_t         Anchor, calibration state, run, last offset,
                                            last C, last code
evt               out    ref_evt_t          Event pulses for the counters and interrupts
================= ====== ================== ============================================

``ref_sample_t`` and ``mbx_req_t`` are type parameters with defaults in
``mtsu_pkg``. ``ref_cfg``, ``period``, ``cal_start`` and ``cal_abort`` are
registered once at the input, so a REF_CTRL write that sets CAL_LOG2 and
CAL_START together starts a calibration of the new length. ``mbx`` is used
in the cycle in which it arrives, so the sample carries the time base of the
cycle in which MBX_SEQ took effect.

4.12.2 Edge capture
~~~~~~~~~~~~~~~~~~~

``pps_in`` enters ``mtsu_sync`` (two rising-edge stages) and ``mtsu_sync_neg``
(two falling-edge stages and a rising-edge retiming stage). Both reset high,
so a pulse that is high when the reset ends is not taken as an edge. A rising
edge seen by the rising-edge path opens the capture of one PPS edge. The
time base is delayed by one and two cycles, and each path copies the delayed
values at its own detection. For a PPS edge before core edge n, the copies
hold E(n) as follows.

=================== ================================== ==============================
Path                Detected in the cycle after edge   Copy holding E(n)
=================== ================================== ==============================
Rising edge         n + 1                              one cycle delay
Falling edge        n + 1, for d > T/2                 one cycle delay
Falling edge        n + 2, for d < T/2                 two cycles delay
=================== ================================== ==============================

The falling path always reports within the detection cycle of the rising
path or the one after, so the capture is released two cycles after the
rising-path detection. The code is sampled in the same cycle, which is at
least two core edges after the PPS edge, as the interface specification
requires. The sampling register is a plain register because the code is
stable by protocol at that time.

The table fraction f(c) selects the path. The falling path is used when
f(c) is below 1/4 or at least 3/4, and then its early copy for f(c) at least
3/4 and its late copy below 1/4. The rising path is used otherwise. Each
selected path samples the input at least a quarter period from its
transition. When the falling path missed the edge (a pulse shorter than a
cycle), the rising path is used.

4.12.3 Captured instant
~~~~~~~~~~~~~~~~~~~~~~~

``mtsu_ref_stamp`` computes C = E(n) - f(c) x R(n - 1) with the product
rounded to the nearest time-base unit. The table read takes one cycle. The
product of the 16-bit fraction and the 44-bit rate is formed one multiplier
bit per cycle in carry-save form, so each cycle holds one row of full
adders, and the halving of each step is exact because the carry vector
carries twice its weight. Two cycles add the sum and carry vectors, and three cycles
subtract the product from E(n), one 24-bit segment each.

R(n - 1) is the rate of the interval that holds the pulse. It is taken from
``rate_tb``, which shows R(n) with the timing of ``tod`` (section 3.11), so
R(n - 1) is the value of the cycle before the one in which ``tod`` showed
E(n). ``mtsu_ref_edge`` delays ``rate_tb`` by one to three cycles beside the
time-base delays, and each detection copies the rate one cycle older than
its copy of the time base, so every copy of E(n) in the table of section
4.12.2 is held together with its R(n - 1). The stamp takes the three rates
with the time-base copies at its start and selects the rate with the copy,
so C follows its definition across every change of the applied rate.

4.12.4 Validation
~~~~~~~~~~~~~~~~~

Validation runs while PPS_EN is set and no calibration runs, and for one
cycle more after a calibration ends, in which the anchor is dropped. Every
time compare uses whole nanoseconds of the time base, modulo 2^48, in a
pipeline of 24-bit segments (``mtsu_ref_deadline``), except the window checks
of C, which use all 64 bits.

A rising edge opens a candidate unless a candidate is open. The candidate
records E of its detection cycle. It becomes a glitch when another rising
edge arrives or the synchronized input is low before its deadlines pass
(PPS_GUARD and PPS_MIN_WIDTH after the recorded time). Widths are resolved
to about two core cycles. When the guard deadline passes, a glitch is
counted, and any other candidate goes to the decision.

PPS_GUARD values below 64 ns are raised to 64 ns. This covers the capture
of C (23 cycles) and the decision (9 cycles), so a decision never waits for
C and never meets another decision.

The decision runs two window checks in parallel, ``|C - X| <= PPS_WINDOW``
and ``|C - Y| <= PPS_WINDOW``, where Y is the last early candidate plus one
period.
Each computes U = C - X + W in the time base and tests 0 <= U <= 2W, over
seven cycles. The outcome follows section 8.3 of the interface
specification. The K-th candidate of an early run is accepted and counted as
an accept and a reanchor, not as early. X and Y are then updated by adding
the period at bit 16 in two cycles, first the low 20 bits of nanoseconds and
then the upper 28 bits with the carry. The upper part adds only the top 10
bits of the period, so the split lies below the middle.

A pulse is missing when the time base has passed X + PPS_WINDOW + 33 ns, no
candidate is open or being decided and the anchor is set. The margin is
longer than the detection delay, so a pulse whose C lies inside the window
has always opened its candidate by then, and an on-time candidate whose
guard time runs past X + PPS_WINDOW is accepted rather than counted missing.
After a missing pulse X advances by one period.

4.12.5 Offset
~~~~~~~~~~~~~

An accepted pulse starts ``mtsu_ref_convert``, which takes the time-of-day
bus of its first cycle m. It forms x = ToD(m) + 5 x 10^9 ns - (E(m) - C)
from the nanoseconds and fraction alone, because seconds are whole periods
and the added 5 x 10^9 ns keeps x positive for any guard time without
changing x modulo the period. A restoring division by the period, one
quotient bit every two cycles over 34 bits, leaves the remainder r of the
whole nanoseconds, and the fraction is carried unchanged. The offset is
r - P when 2r > P, and r otherwise, so a tie gives +P/2. The comparison
takes the borrow of P - 2r, so that no zero test follows the subtract. A
step between the pulse and cycle m gives an offset in the new epoch.

A pulse accepted before PPS_EN is cleared or a calibration starts still
yields its sample. The accept and reanchor events pulse with the sample, in the cycle in which
``pps_smp_valid`` rises and ``stat`` shows the new offset and C. The
conversion takes 76 cycles. Accepted pulses are spaced by at least
REF_PERIOD - PPS_WINDOW, so the converter is always free for periods of
10 us or more with a window below half the period. A pulse accepted while
the converter is busy restarts it, and the earlier pulse yields no sample
and no accept event. An assertion flags that case.

4.12.6 Calibration
~~~~~~~~~~~~~~~~~~

The histogram holds 256 counts of 17 bits, two to a word, in a 128-word
``mtsu_ram_1r1w``. It is not cleared by a sweep. A touched bit per code is
cleared at the start, and a code reads as zero until its first count, so
edges are counted from the first cycle of the calibration. Each edge is a
read in its capture cycle and a write of the updated word in the next, which
the 16-cycle minimum spacing of calibration edges covers.

After 2^K edges the build sweep reads the codes in order, accumulates H(c),
and computes (2 H(c) + h(c)) x 2^(15 - K) with a shift of K - 8. The value
1.0, reached by a code above every count, is held at 0xFFFF. Four fractions
are packed into each word of a second 128-word RAM, which holds two banks.
The sweep writes the inactive bank, and the bank select flips in the cycle
after the last write, together with CAL_DONE and CAL_VALID. A capture reads
the active bank. Until the first calibration completes since reset the
table RAM is not read for the result and f(c) = (2c + 1) / 512 is used.

CAL_START during a calibration restarts it, and takes priority over
CAL_ABORT in the same cycle. CAL_ABORT ends the calibration with the old
table. A calibration of 2^K edges ends 260 cycles after its last edge.

4.12.7 Mailbox
~~~~~~~~~~~~~~

A commit is checked in the cycle it arrives. While MBX_CTRL.EN is clear a
commit is ignored and the reference number is dropped, so the first commit
after EN is set is accepted. An accepted commit loads the sample register
with the offset and ``tod.tb`` of that cycle. When a sample is still waiting
and ``mbx_smp_ready`` is low in that cycle, ``evt.mbx_overwrite`` pulses with
``evt.mbx_accept``.

4.12.8 Timing
~~~~~~~~~~~~~

The following table gives the latencies, in core cycles.

================================================ ==================
Step                                             Cycles
================================================ ==================
PPS edge to rising-path detection                1 to 2
Detection to candidate open and code sample      2
Candidate open to C                              23
Decision (window checks) to accept               9
Conversion                                       76
Sample valid after the guard time, measured      91 to 92
Mailbox commit to sample valid and event         1
Calibration, last edge to CAL_DONE               260
================================================ ==================

4.12.9 Resets
~~~~~~~~~~~~~

``rst_n`` clears every register: candidate, anchor, run, histogram touched
bits, table bank and CAL_VALID, converter and both sample channels. The
RAM contents are not reset and are never used before they are written. A
calibration in progress is lost and the ideal table applies after the
reset. Both sample valids and all events are low during reset.

4.12.10 Implementation results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the results of ``make synth-units`` for the unit
alone, for ASAP7 at the slow corner and a 1.739 ns clock, with ideal clocks
and wire loads by fan-out.

============================================ ==================
Quantity                                     Value
============================================ ==================
Cells                                        12,369
Area, including six register files           2,996 µm²
Worst setup slack, all paths                 -20 ps
Worst setup slack, register to register      -20 ps
Worst setup slack, layout estimate           +39 ps
Worst hold slack, fast corner                +15 ps
============================================ ==================

The six register files are the four 32x46 tiles of the histogram and the
two 64x64 tiles of the table. The worst path runs in the converter
(``state_q`` to ``above_q``), not through a RAM.

``pps_in`` is asynchronous and enters only the two synchronizer wrappers, so
the constraints give it a false path. The layout of the unit alone is given
in the sign-off document, section 3.1.

4.12.11 Unit test
~~~~~~~~~~~~~~~~~

``tb_ref_capture`` drives the time-of-day bus with its own 88-bit time base,
the 28-cycle rate lead and steps, ``rate_tb`` with the timing of the bus,
and a converter model whose code is that
of the true edge instant. An edge within 150 ps of a clock edge of either
polarity is moved 200 ps across it at random, which stands for a
synchronizer that resolved the other way. A model of section 8 of the
interface specification gives the expected events. The captured instant of
every sample must lie within one time-base unit of the testbench's own C
(section 8.1 of the interface specification, ideal or calibrated table),
its offset must equal exactly the offset that section 8.3 gives for that C,
and it must lie within 50 ps of the offset of the true instant. The servo
side is ready three cycles in four. The following table lists the
scenarios.

========================= =====================================================
Scenario                  Checks
========================= =====================================================
Clean train               6 pulses with 50 ns jitter, the first anchors
Missing                   One pulse left out, the anchor kept
Early and glitches        Early pulse at half a period, a 40 ns pulse, two
                          edges 500 ns apart
Glitch on time            A 30 ns pulse in place of the pulse, glitch and
                          missing
Steps                     Steps of +3 ms and -1 s between pulses, and one
                          between a pulse and its conversion
Rate                      +50 ppm rate, edges swept across the cycle
Near edges                16 pulses within 120 ps of rising and falling edges
Phase jump                5 us jump, 3 missing, 2 early, then a reanchor
Enable                    PPS_EN cleared and set, the anchor dropped
Abort                     Calibration aborted, ideal table kept
Calibration               Bins of 0.55 to 1.45 LSB, a restart after 300 edges
                          of a skewed phase, 1,024 edges, then 12 pulses
Mailbox                   Sequence 5, 6, 8, 9, 9, 10, an overwrite under
                          backpressure, a commit with EN clear, restart at 3
Reset in train            Core reset with a candidate open, then a new train
Reset in calibration      Core reset during counting, ideal table after it
Rate changes at pulses    16 pulses, each with a change across the largest
                          rate limit (2^32 - 1 units of 2^-40 ns either side
                          of nominal) at edge n - 2, n - 1, n or n + 1, at
                          phases that use each of the three sample copies
Commit after reset        A mailbox commit in the first cycle after a reset
========================= =====================================================

The test passes in both simulators on its listed seed, and on seeds 2 to 12
in Verilator from a random initial state and 2 to 5 in the four-state
simulator. On the listed seed the largest offset error against the
true instant was 4.3 ps in Verilator and 5.4 ps in the four-state simulator,
with 258 and 233 edges moved.

4.13 Servo
----------

``mtsu_servo`` runs the loop of the interface specification, section 8.5,
over the samples of the selected reference. It drives the rate word that the
register block passes to the time-of-day counter while SERVO_CTRL.EN is set,
and it requests steps through the register block. Updates come at most once
per update interval of at least 10 µs, so one small sequential datapath
serves every update: two three-input adders, one multiplier and a
sequencer. One instance serves the block. The servo also tracks the
landing of each step and discards samples measured before it. The unit holds four submodules:
``mtsu_servo_intake`` (sample handshake and working settings),
``mtsu_servo_add`` (the adder, two instances), ``mtsu_servo_mul`` (the
multiplier) and ``mtsu_servo_hold`` (the holdover timer).

The following table lists the ports.

=================== ========= =====================================================
Port                Direction Meaning
=================== ========= =====================================================
``clk``             in        Core clock
``rst_n``           in        Core reset, active low, asynchronous
``cfg``             in        ``servo_cfg_t`` from the register block
``nominal``         in        Nominal rate word (``tod_cfg.nominal``)
``rate_limit``      in        Rate limit in rate-word units (``tod_cfg.rate_limit``)
``period``          in        Reference period in ns (``tod_cfg.period``)
``tod``             in        Time-of-day bus, of which only ``tb`` is used
``pps_smp_valid``   in        PPS sample waiting
``pps_smp``         in        PPS sample (``ref_sample_t``)
``pps_smp_ready``   out       Servo takes the PPS sample
``mbx_smp_valid``   in        Mailbox sample waiting
``mbx_smp``         in        Mailbox sample (``ref_sample_t``)
``mbx_smp_ready``   out       Servo takes the mailbox sample
``sw_step``         in        One-cycle pulse, a software step was issued
``step_req``        out       Servo step waiting
``step``            out       Step size (``step_t``), constant while ``step_req``
``step_ack``        in        One-cycle pulse, the servo step was issued
``rate``            out       ``nominal`` plus the clamped adjustment
``stat``            out       ``servo_stat_t``: state, run counts, offset, F, F + P
``evt``             out       ``servo_evt_t``: update and its kind, events
=================== ========= =====================================================

4.13.1 Sample intake and settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both ready outputs are one signal. It is high while the sequencer is idle,
except in reset and until the second rising edge after its release, in the
cycle after a take, and in a cycle in which a restart after a software step
is applied. A sample
of the source not selected is taken and dropped in the cycle of its
handshake. A sample of the selected source is captured from the port in the
handshake cycle, and the sequencer starts on it in the next cycle, so that
no input port drives a wide register enable.

Settings are latched into working registers in every cycle in which the
sequencer is idle and not starting on a sample, and in every cycle of the
step wait. ``rate_limit`` and ``period`` are latched with them.
SERVO_CTRL.EN and SRC pass one input register first. A sample taken in the
cycle in which its source is deselected or EN is cleared is dropped like a
sample of the other source. The derived values are registered from the
working copy and are valid two cycles after a latch, which the sequencer
never reads earlier. They are the interval I and the tolerance G in
time-base units, G less I, and the negated limit. I and G are shifts of
the settings (G is ``period`` times 2^15 with the PPS source and the
interval times 2^13 with the mailbox), and G less I is subtracted in two
halves of 25 and 24 bits.

4.13.2 Datapath
~~~~~~~~~~~~~~~

Every sum is formed by ``mtsu_servo_add``, which compresses three 66-bit
operands and two carry-in bits into carry-save form when loaded and adds the
two vectors in three 22-bit segments, one per cycle, with the carries
registered between them. Two instances (x and y) run side by side, so that a
comparison against a threshold from both sides, or a clamp against both
limits, takes one operation. An operation takes five cycles: operand load,
three segment cycles, and a cycle in which the sequencer reads the sums,
writes the results and picks the next operation. Comparisons test the sign
of a difference taken one less than the bound, so that "above" needs no zero
test.

The sequencer registers its operation enables (operation and multiply state,
operand load, operation done and multiplier start) and a one-hot copy of its
state from the next state and phase. The operand selects and the result
loads take the one-hot copy. Each enable loads about a hundred flops, and a
decode of the state in front of them did not fit the core clock. The
registered enables equal the decodes in every cycle, so the latencies below
are unchanged. Each operand is the OR of the terms of the states whose
one-hot bit is set, because a priority chain over all states did not fit
either, and a case marked unique is checked by the simulator before the
reset has made the copy one-hot.
A rejected sample leaves F and the adjustment alone at the commit instead
of copying them into the result registers, which keeps the outlier compare
off the load enables of those registers.

``mtsu_servo_mul`` multiplies an unsigned 48-bit magnitude by an unsigned
32-bit gain. It adds two partial products per cycle into a carry-save upper
part with two 3:2 compressors and retires two exact low bits per cycle, so
it needs 16 cycles and no carry-propagate add. The signed, floored product
over 2^16 is then formed by one adder operation: the upper part and the
upper 16 retired bits are added, or for a negative product their complements
are added with a carry-in of two less a sticky bit from the low 16 retired
bits. This gives floor(±p / 2^16) exactly for both signs. Products are
therefore exact, and F, P and the adjustment are the results of section 8.5
in integer arithmetic, with no rounding other than the specified shifts.

Every sample of the selected source starts with the stale operation, which
forms T − L from the sample time base T and the landing L of the last step
(section 4.13.4). A stale sample is discarded there and pulses
``evt.stale``. The update grid of section 8.5 of the interface
specification is kept as the next boundary B, a 64-bit time-base value. A
sample that is not stale takes the gate operation, which forms T − B + G (x) and T − B + G − I (y) from the
sample time base T. A sample that is neither a first sample nor has x at
or above zero is discarded there. A used sample then takes the grid
operation, which forms the boundary after it (x) and −O (y). The boundary
is B + I, or T + I for a first sample or when y was at or above zero. Both
signs are taken at bit 63, so the comparisons hold across a wrap of the time
base. The following table lists the operations of each kind of update, in
order, after the gate, the grid operation and the threshold test (\|O\|
against SERVO_STEP_THRESH from both sides).

================ ==================================================================
Kind             Operations after gate, grid and threshold
================ ==================================================================
Step counted     clamp(F)
Step taken       O − O1 both ways, multiply by SLOPE_GAIN, floor, F − t, clamp,
                 \|O\| + 0.5 ns, seconds split against 10^9 and 2 × 10^9
Rejected         O − prediction against the threshold both ways, then O − last
                 rejected both ways while an outlier run is open
PI update        outlier tests as above when enabled, multiply \|O\| by KP, floor,
                 multiply by KI, floor, F + I, clamp, F + P, clamp
================ ==================================================================

The following table gives the cycles from the handshake cycle of a sample
to ``evt.update``, or to ``evt.stale`` for a stale sample. They are the
figures measured in simulation before the stale operation was added, plus
its five cycles. Ready is low from the cycle after the handshake until the
cycle of ``evt.update``, and after a step decision until the step is
acknowledged.

================ ================
Decision         Cycles
================ ================
Stale            8 (ready again)
Not used (gate)  13 (ready again)
Step counted     29
Step taken       72
Rejected         29 to 34
PI update        90 to 100
================ ================

``evt.update`` is high for one cycle per used sample. In that cycle
``evt.kind`` gives the decision, ``stat.offset`` holds the sample's offset,
``stat.freq`` the new F and ``stat.adj`` the new clamp(F + P), and
``evt.outlier`` is high with it for a rejected sample. F and the adjustment
of a running update are kept in working registers and copied to ``stat``
together, at the edge that raises ``evt.update``.

4.13.3 Step handshake
~~~~~~~~~~~~~~~~~~~~~

At the N-th sample of a step run, ``step_req`` rises with ``evt.update``,
with ``step.neg`` set for a positive offset, ``step.sec`` from 0 to 2 and
``step.ns`` below 10^9. It stays high with ``step`` constant until
``step_ack``, and ``evt.step`` pulses in the cycle after the acknowledge.
The state is STEP_RUN and ``stat.step_wait`` is set while the request waits.
No sample is taken during the wait, so each sample sees the step applied or
cancelled. The request is dropped without an acknowledge in the cycle after
``sw_step``, and within two cycles of SERVO_CTRL.EN falling. The register
block must not issue a servo step once the request is low. A software step
that arrives after the handshake of a sample cancels the step that the
update of that sample decides: ``evt.update`` reports the kind "step taken"
but no request is raised. A software step in the handshake cycle itself
makes the sample stale (section 4.13.4), so it decides nothing.

4.13.4 Steps in flight and stale samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both kinds of step reach the servo in the cycle after their issue edge w,
as ``sw_step`` or ``step_ack``. Either one sets an in-flight flag and loads
a counter with 58. The counter runs down once per cycle, and in the cycle in
which it reads zero the time base on ``tod.tb`` is E(w + 59), the first
value of the new epoch of section 7.2 of the interface specification. That
value is latched as the landing L, a valid flag is set and the flag clears.
No port from the time-of-day counter is needed, because the latency is
fixed. Steps of size zero from latency or asymmetry writes never reach the
servo and leave L alone.

In the cycle after the handshake of a sample of the selected source, the
in-flight flag and the valid flag are copied. The stale operation then
finds the sample stale when it was in flight, or when L is valid and T − L
is negative at bit 63. The landing is dropped at the second change of
time-base bit 61 (bit 45 of the nanoseconds) after it, between 2^45 and
2^46 ns later, which is long before the sign of T − L can wrap at 2^63
time-base units. L and its flags are kept across EN and SRC changes and are
cleared only by the reset.

A stale sample returns the sequencer to idle. It restarts the holdover
timer, because the timer restarts on every take, and leaves the grid, the
runs, the prediction, F, P and the state as they were. The register block
counts ``evt.stale`` in SERVO_STALE_CNT.

4.13.5 Holdover
~~~~~~~~~~~~~~~

``mtsu_servo_hold`` registers ``tod.tb`` and subtracts the time base at its
last restart in three segments (fraction, 24 bits, 24 bits), one per cycle,
then compares the whole nanoseconds elapsed with SERVO_HOLDOVER. The flag is
masked for five cycles after a restart. The timer restarts when EN is set,
when SRC changes and when a sample of the selected source is taken, stale or
not, with the time base of that cycle. Holdover is entered from TRACK or STEP_RUN with the
sequencer idle: the adjustment becomes F (P zero), F is kept, the step and
outlier runs and the prediction are cleared, and ``evt.hold_enter`` pulses.
The next sample of the selected source that is not stale is used as a
first sample and starts a new grid, and ``evt.hold_leave`` pulses with its
``evt.update``.

4.13.6 Enable, restart and source change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Setting EN clears F, the adjustment, the runs and the prediction, sets the
state to TRACK and marks the next sample as a first sample. Clearing EN sets
the state to OFF with F and the adjustment zero, so ``rate`` returns to
``nominal``, and takes effect at the next settle cycle (at most one update
later). ``sw_step`` sets a pending restart, applied when the sequencer is
idle and not starting on a sample: the runs and the prediction are cleared
and the next sample is used as a first sample. A restart applied in the
cycle in which the sequencer starts would clear the pending flag before the
update ends, and the update could then request a step. F and P are kept, and a state of STEP_RUN
becomes TRACK. A change of SRC does the same and also restarts the holdover
timer. It keeps a waiting step request.

4.13.7 Rate word
~~~~~~~~~~~~~~~~

``nominal`` is registered on entry, and ``rate`` is ``nominal`` plus the
sign-extended adjustment, added in two 22-bit stages whose halves always
belong to one adjustment. ``rate`` changes two cycles after ``stat.adj`` and
three cycles after ``nominal``.

4.13.8 Reset
~~~~~~~~~~~~

Every register has an asynchronous reset. After reset the state is OFF, the
working settings hold the reset values of the register map, ``rate`` is
``RATE_NOMINAL``, no request is raised and both ready outputs are low until
the second rising edge after the release.

4.13.9 Corner cases
~~~~~~~~~~~~~~~~~~~

The following table lists how the servo handles corner cases, as section 8
of the interface specification states them.

======================================== ==========================================
Case                                     Behaviour
======================================== ==========================================
Shift in "F + (−O × KI) >> 16"           The shift applies to the product alone,
                                         likewise for the slope term
SERVO_STEP_COUNT or OUTLIER_COUNT of 0,1 The first sample of a run steps, or is
                                         accepted, at once
Change of SRC during a step run          The run is cleared, P stays zero until
                                         the next PI update
Holdover timer start                     Time base in the cycle the sample is
                                         taken, not the sample's own time base
Limit lowered below a held F             Holdover copies F without a new clamp,
                                         and the counter clamps the rate
Software step during an update           The update completes and any step it
                                         decides is cancelled
Software step in the handshake cycle     The sample is stale and discarded
Sample in flight or measured before a    Discarded before the grid, counted,
step landed                              restarts only the holdover timer
No sample near a grid boundary           The next used sample starts the grid
                                         again at its own time base
Step wait                                Samples wait in the reference capture
                                         until the acknowledge
======================================== ==========================================

4.13.10 Implementation results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives synthesis results of the unit alone for ASAP7 at
the slow corner and a 1.739 ns clock, with ideal clocks, as
``make synth-units`` runs it for ``mtsu_servo``. The worst path starts at
the ``sw_step`` input, which the unit constraints delay by half a period,
and ends at the landing registers. The worst path by the layout estimate
runs from the sequencer state into the servo state.

============================= ===============
Quantity                      Value
============================= ===============
Cells                         9,427
Registers                     2,556
Area                          1,644 µm²
Worst setup slack             +103 ps
Register to register          +148 ps
Setup slack, layout estimate  +69 ps
Worst hold slack (fast)       +31 ps
============================= ===============

4.14 RAM wrapper
----------------

Every array of the block is an ``mtsu_ram_1r1w``, with one write port and
one read port on the core clock. Read data is registered and valid in the
cycle after ``re``. A read of the word written in the same cycle returns
undefined data, because the macro library does not give that case.

An array of 4,096 bits or less is built from flops. A larger one is tiled
from the platform's 1R1W register files ``fakeregfile_64x64`` and
``fakeregfile_32x46`` through ``mtsu_ram_tile``, with rows in depth and
columns in width. The wrapper takes the macro that gives the smaller total
area, and counts with each macro the 2 µm placement halo on its pin edge,
so a few 64x64 macros are preferred to many 32x46 macros of the same bits.
The upper address bits select the row to write, and every row takes the
whole write word. The row of the last read is held one-hot, so read data
pass an AND-OR of the rows behind the macros with no decode in the path.
The write mask is tied high.

``fakeregfile_128x64`` is not used. Its platform abstract draws the M4
supply rails 24 nm from the signal pins, closer than the M4 spacing rules
allow, and no layout that held it routed without violations (sign-off
document, section 3.2). Two 64x64 tiles hold the same bits.

The following table gives the tiling of each array over the range of the
build parameters, as rows by columns.

===================== ====== ====== ===================== ==========
Array                 Width  Depth  Macro                 Tiles
===================== ====== ====== ===================== ==========
Deskew bank, D = 16   99     120    ``fakeregfile_64x64`` 2 x 2
Deskew bank, D = 64   99     360    ``fakeregfile_64x64`` 6 x 2
Deskew bank, D = 100  99     540    ``fakeregfile_64x64`` 9 x 2
Deskew bank, D = 128  99     680    ``fakeregfile_64x64`` 11 x 2
Frame buffer          264    256    ``fakeregfile_64x64`` 4 x 5
Frame buffer          264    512    ``fakeregfile_64x64`` 8 x 5
Frame buffer          264    1024   ``fakeregfile_64x64`` 16 x 5
End record queue      51     64     flops                 -
End record queue      51     256    ``fakeregfile_64x64`` 4 x 1
Descriptor queue      147    64     ``fakeregfile_64x64`` 1 x 3
Descriptor queue      147    256    ``fakeregfile_64x64`` 4 x 3
TDC histogram         34     128    ``fakeregfile_32x46`` 4 x 1
TDC table             64     128    ``fakeregfile_64x64`` 2 x 1
===================== ====== ====== ===================== ==========

The default build holds 214 macros (104 per port and 6 in the reference
capture unit), and the reduced build of the layout (one port, deskew depth
16) holds 78.

4.15 Rate history
-----------------

``mtsu_rate_hist`` holds the nominal time N, delays the applied rate into
step with the published time base and keeps the recent changes of the
applied rate. One instance in ``mtsu_top`` serves every port and the
reference capture. Its ports and the fields of ``hist`` are given in
section 3.11.

Nominal time
~~~~~~~~~~~~

N is an 88-bit count (48 integer and 40 fraction bits) that adds
``RATE_NOMINAL`` on every edge. The add is split into four segments of 22
bits, each taking the carry of the one below a cycle later. Segment i starts
i cycles after segment 0, so it holds its bits of the whole sum i cycles
late, and the upper three segments are realigned before ``nom`` takes bits
87:24. N starts on the edge on which the time base starts. Counting the
cycle in which the reset is released as cycle 0, ``nom`` is zero up to cycle
27 and (c − 27) × ``RATE_NOMINAL``, truncated to 16 fraction bits, in cycle
c after that. ``tod.tb`` of the time-of-day counter follows the same rule
with the applied rate, so ``nom`` equals ``tod.tb`` for as long as every
applied rate since the reset has been nominal.

Rate alignment
~~~~~~~~~~~~~~

The rate visible on ``rate`` in cycle c is the difference between the time
base published in cycle c + 28 and the one published in cycle c + 27
(section 4.10), which is R(n) for the edge n that ``tod`` shows in cycle
c + 27. ``rate_tb`` is therefore ``rate`` delayed by 27 registers. They
reset to ``RATE_NOMINAL``, the reset value of the applied rate, so
``rate_tb`` is correct from the release of the reset on.

Rate over nominal
~~~~~~~~~~~~~~~~~

ρ is formed without a divider as floor(R × K / 2^44), where the constant
K = ceil(2^72 / ``RATE_NOMINAL``) = 0x93333334. K exceeds 2^72 /
``RATE_NOMINAL`` by less than one and R is below 2^44, so the product
exceeds R × 2^28 / ``RATE_NOMINAL`` by less than one. The result is the
truncated ρ or one unit above it. An exact floor would need a 73-bit
constant. One unit of ρ moves a mapped instant by 2^−28 of its distance
from the change, which is below 0.04 ps over the whole window.

The multiply takes seven stages: sixteen products of 11 by 8 bits, joined
in pairs into eight partial products of 11 by 16 bits, a carry-save tree to
two vectors, and four segment adds of 19 bits. Whole 11 by 16 bit products
missed the slow corner by 48 ps in the default build (``make synth``). It
starts from the first register of the rate delay, because the rate arrives
late in the cycle, and its result passes 20 further registers, so that ρ(R(n − 1))
is ready in the cycle in which ``tod`` shows edge n. Results that come from
the reset values of the pipeline are replaced by 2^28, the ρ of the nominal
rate, which is what the rate delay holds after the reset.

Change table
~~~~~~~~~~~~

A change flag is formed between the first two registers of the rate delay
and travels with them, so the table sees a register and not a 44-bit
compare. In the cycle in which ``tod`` shows edge n and the
flag is set, N(n), the low 32 bits of E(n) and ρ(R(n − 1)) enter
``seg[0]``, every entry moves down by one and ``seg[3]`` becomes the
horizon. Each entry carries its age in edges. An entry leaves the window
after an age of 4,710 edges, which is the last count for which
N(n) − N(b) < 2^29 holds, because the window is 4,710.4 nominal cycles long.
The window ends 0.4 cycle away from a whole count, so the truncation of N
cannot move it, and the age compare replaces a 32-bit subtraction per entry.
An entry that leaves the window stays invalid until it is pushed out.

The set of edge n is published in the cycle after ``tod`` shows that edge.
Its time of day, rate and nominal time are registered copies of ``tod``,
``rate_tb`` and ``nom``, and the table and horizon are the table registers
themselves, so every field belongs to the same edge.

Assertions
~~~~~~~~~~

The unit asserts that the published time base advances by ``rate_tb`` of
the cycle before, truncated to 16 fraction bits, or one unit more, that
``nom`` advances by the nominal rate and equals ``tod.tb`` while the rate has
stayed nominal, that valid entries are newest first with rising ages and lie
in the window, that a valid horizon lies behind a valid ``seg[3]``, and that
the set and a new entry carry the values of their edge.

Implementation results
~~~~~~~~~~~~~~~~~~~~~~

The following table gives synthesis results of the unit alone for ASAP7 at
the slow corner and a 1.739 ns clock, with ideal clocks, from
``make synth-units`` with the reciprocal products in halves.

============================= ===============
Quantity                      Value
============================= ===============
Cells                         8,842
Area                          1,753 µm²
Worst setup slack             +123 ps
Setup slack, layout estimate  +209 ps
Worst hold slack (fast)       +31 ps
============================= ===============

Unit test
~~~~~~~~~

``dv/unit/tb_rate_hist.sv`` drives the rate and a time base that starts and
advances as section 4.10 gives, with random values in the other time-of-day
fields. It computes the expected set from the definitions of section 3.11,
the window as a compare of N values and ρ in exact integer arithmetic, and
checks ``nom``, ``rate_tb`` and every field of ``hist`` in every cycle, with
ρ allowed one unit above the floor. The rates include small and large
steps, random 44-bit words, 1 and 2^44 − 1. The sequence runs a change in
the first cycle after the release, eight changes on consecutive edges, six
changes 700 edges apart, long quiet stretches in which every entry ages out,
a change on the edge on which the oldest held entry leaves the window and on
the edges before and after it, random bursts, and a core reset with changes
in the table and in the multiply. It also requires that a full table, a
valid horizon and an expired entry were seen.
