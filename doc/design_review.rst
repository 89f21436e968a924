==================================
Melfi-TSU Design Review Findings
==================================

1. Method
=========

The microarchitecture plan was read against the requirements by reviewers
who had no part in it. They worked concrete cases through the plan (requests
that meet on one state, full queues, errors and resets in mid-operation) and
recomputed its budgets. Only faults shown by a failing case were kept. The
plan was fixed before the RTL was written, and a second reading of the fixed
plan added the cases of section 3.

2. Findings on the plan
=======================

The following table lists each finding, its fix and the test or run that
covers it. Test names refer to ``dv/tests/list.txt`` and unit testbenches to
``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A Gray jump or lane reset on the physical lane that carries the
       reference marker, or a parity error in a marker word, shifts every
       lane's deskew offset by 1 ns or more while stamps on healthy lanes stay
       marked valid for a marker interval.
     - high
     - Offset sets carry the worst tracker status of the round and are
       invalid after a marker parity error. A set replaces the old one only
       when complete. A port fault, a realignment or a tracker restart clears
       the offsets. Stamp status combines the lane's tracker and the set.
     - ``lane_reset_earliest``, ``marker_parity``
   * - 2
     - A start block followed at once by a sync-header error or a port fault
       opens a frame with no data. Pairing by order then gives every later
       frame its predecessor's stamp, marked valid.
     - high
     - Starts are numbered and every opened frame ends with exactly one end
       or cancel record. Empty frames are cancelled with their stamps. The
       committer checks the numbers.
     - ``start_then_error``, ``fault_after_start``, committer assertion
   * - 3
     - A 20 us step moves every later PPS pulse outside an acceptance window
       anchored in pre-step time, so the servo never leaves holdover.
     - high
     - The validation anchor is held in the time base, which is never
       stepped, and moves after K consistent pulses.
     - ``pps_step_between_pulses``, ``pps_reanchor``, ``servo_convergence``
       (one step of 20 us, then valid updates)
   * - 4
     - Coming out of holdover, a step overwrites the frequency term with the
       slope of the step samples, which is near zero, and a second step
       follows.
     - medium
     - Superseded by case 3.1 below.
     - ``servo_step_after_lock``, ``tb_servo``
   * - 5
     - Latency or asymmetry applied only when no start is in flight never
       applies under line-rate traffic, and applied at a gap it makes stamps
       decrease within an epoch.
     - medium
     - New values apply in the conversion stage with a zero-size step, so
       the stamps that use them carry a new epoch.
     - ``latency_change``
   * - 6
     - Referencing stamps to PCS lane 0 moves every stamp by the delay
       difference between physical lanes when a retrain moves lane 0.
     - medium
     - The round reference is the earliest mapped marker of the round.
     - ``lane_assign``
   * - 7
     - After one gap in the mailbox sequence every later write is rejected.
     - medium
     - A rejected number becomes the reference for the next write.
     - ``mailbox_sequence``, ``tb_ref_capture``
   * - 8
     - Lane fault recovery took two intervals plus a round, and a slot that
       lost block lock kept marker lock for four more intervals.
     - medium
     - Rings keep their latest marker position and alignment uses the round
       in which the last lane locks. Loss of block lock clears marker lock.
     - ``lane_fault_recovery``
   * - 9
     - The front end adds about 1.7 blocks of latency spread, so legal skew
       near the deskew depth faults the port in about 10 % of seeds.
     - medium
     - The fault is raised above the deskew depth plus three entries.
     - ``deskew_limit`` at depths 16, 64 and 128, ``tb_deskew``
   * - 10
     - Frames of 65 to 70 bytes need more than 75 % of the output cycles.
     - low
     - The limit is stated in the interface specification, section 6.3.
     - ``frames_65``
   * - 11
     - A reference period under about 40 us folds a 20 us offset to near
       zero, so the servo never steps.
     - low
     - Offsets are taken modulo the reference period, which is stated.
     - ``servo_convergence`` (reference period 1 ms for a 20 us offset),
       ``servo_interval``

3. Second reading
=================

The following table lists the cases of the second reading of the fixed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 3.1
     - A converged servo adds the oscillator error to its frequency term again
       at each step, so a disciplined clock steps repeatedly at its rate
       clamp.
     - high
     - At a step the frequency term is replaced by the slope less the applied
       rate adjustment.
     - ``servo_step_after_lock``, ``tb_servo``
   * - 3.2
     - With the selected reference dead, a change of source waits for a
       sample of the dead source and never applies.
     - medium
     - Servo settings apply whenever the servo is idle, holdover included.
     - ``servo_source_switch``, ``tb_servo``
   * - 3.3
     - One bit error in one alignment marker makes a mixed round, a port
       fault and a lost marker interval of frames.
     - high
     - Locked slots mark markers by position and count the mismatch. A port
       fault needs marker positions that disagree.
     - ``marker_bit_error``, ``tb_deskew``
   * - 3.4
     - A lane counter frozen by a long lane reset or a stopped clock resumes
       with legal steps, so the tracker never restarts and winds up.
     - high
     - A count unchanged for four core samples drops acquisition, and a fresh
       acquisition starts when it moves.
     - ``lane_clock_stop``, ``tb_lane_tracker``
   * - 3.5
     - A 64-bit time base with 40 fraction bits wraps every 16.8 ms, so PPS
       validation at a 1 s period accepts false pulses.
     - medium
     - The time base has 48 integer bits and all 40 fraction bits of the
       rate, and its upper 64 bits are published.
     - ``pps_default_period``
   * - 3.6
     - A PPS edge just before a core edge is captured a full cycle late by a
       synchronizer with fixed delay.
     - medium
     - Sample on both edges and let the TDC code select the sample.
     - ``pps_near_edge``, ``tb_ref_capture``

4. Review of the landed block
=============================

The landed RTL and constraints were read against the specification in the
same way. The following table lists the cases found and their fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 4.1
     - With an update interval of four reference periods the servo used
       every third pulse, because its gate opened three quarters of an
       interval after the last used sample. The gains, set per interval,
       were then off by a third.
     - medium
     - Updates follow a grid of boundaries one interval apart on the time
       base, with a tolerance of half a reference period (PPS) or an eighth
       of the interval (mailbox). A missing pulse moves only its own update.
     - ``servo_grid``, ``servo_interval``, ``tb_servo``
   * - 4.2
     - A servo step shortly before a second boundary made the PPS output
       skip that second, because the next tick was searched for only after
       the step had landed.
     - high
     - Ticks are held on the time base as two grids, one for the offset in
       force and one for the offset of a pending step, and a step is held
       until its grid is found. Every tick that the stepped time reaches
       gives one pulse, however soon after the step.
     - ``pps_step``, ``tb_tod``
   * - 4.3
     - Reads of the deskew ring and reader, the frame writer, the flop FIFO
       and marker lock could index past arrays whose size is not a power of
       two. Control kept the index in range, but nothing in the logic did.
     - low
     - Index ranges are padded to a power of two.
     - ``make elab`` prints no such warning, ``deskew_limit`` at depths 17
       and 100
   * - 4.4
     - The constraints declared every lane clock asynchronous to the core
       clock, so the bits of a Gray-coded lane cycle count or FIFO pointer
       could arrive more than a core cycle apart after layout. The tracker
       would flag the jumps and stamps would be lost.
     - medium
     - Every Gray-coded crossing has a maximum delay of one core period,
       without clock latency, and a minimum of zero. The other crossing
       paths stay false.
     - ``make synth`` and ``make pnr`` timing reports

The changes above were read again in the same way, which found the cases
below. Each has a directed unit case and a top-level test, and every fix
passes both in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 4.5
     - A step requested within about 20 cycles of the core reset release
       waits for the first tick search, so it lands about 100 edges after
       its request. STEP_CTRL.BUSY has cleared by then, and a second step
       is taken from a sample before the first one, which leaves the PPS
       output on the wrong phase until the next step.
     - high
     - Fixed. A step takes over the first tick search at once, and a
       search before the pipeline has filled uses the reset values as its
       sample, so every step lands 58 edges after its request and BUSY
       covers it.
     - ``tod_second_step``, ``step_after_reset``
   * - 4.6
     - A change of REF_PERIOD is used in the cycle in which it is written.
       The next tick is the last tick plus the new period, not a multiple
       of it, the two halves of that add can mix the old and new period,
       and a change during a step's tick search puts the new grid on
       neither period.
     - medium
     - Fixed. Each grid keeps the period of the search that loaded it, and
       a period change starts a search of its own that lands 58 edges later
       without a step. A change during a step waits for the first stepped
       sample.
     - ``tod_period_change``, ``tod_period_change_step``,
       ``pps_period_change``
   * - 4.7
     - A change of PPS_WIDTH between a rise and the completion of its fall
       target gives a pulse of neither width.
     - low
     - Fixed. The width is taken once, with the tick, 13 cycles before the
       rise.
     - ``tod_width_change``, ``pps_width_change``, ``pps_step``
   * - 4.8
     - A software step in the handshake cycle of a sample does not cancel
       the step that the update of that sample decides, so the offset is
       corrected twice. The restart after the software step was applied in
       the cycle in which the update started and cleared the pending flag
       that cancels the step.
     - medium
     - The restart waits until the sequencer is idle and not starting. A
       sample taken in the cycle of the software step is stale (row 4.9)
       and decides nothing. A software step cancels every servo step decided
       from a sample taken before it lands.
     - ``servo_step_at_sample``, ``servo_stale``, ``servo_step_sweep``
   * - 4.9
     - Samples captured between a step request (software or servo) and its
       landing carry the old offset and were used as the first sample after
       the step. With SERVO_STEP_COUNT of 1, a sample in flight across a
       software step of 20 us is over the threshold and requests a second,
       servo, step of the same size.
     - high
     - The servo finds the landing E(w + 59) of every software and servo
       step on its own and discards every sample taken before the landing
       or with a time base before it. Discarded samples restart only the
       holdover timer and are counted in SERVO_STALE_CNT (interface
       specification, section 8.7).
     - ``servo_stale`` (unit case, and the top-level test at
       SERVO_STEP_COUNT 1 and 2)


5. Review of the frame check addition
=====================================

The plan of the frame check (design document, section 4.9.5) was read in
the same way before its RTL was written, with cases worked through its
meeting with the writer and the committer. The following table lists the
cases found and their fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - The end record of frame A is held back by the check's latency while
       frame B behind it is dropped or cancelled. B's record, which skips
       the check, reaches the committer first, the committer meets B's
       number against A's stamp and resynchronizes, and A loses its stamp.
     - high
     - Every record of the writer (end, truncation, drop and cancel) passes
       through the check, one in-order delay of ``FCS_LATENCY`` cycles,
       before the end pointer and the resolved number move.
     - ``fcs_behind_good``, the committer's start number assertion,
       ``frame_out`` (cancel and drop right behind a kept frame, stamps one
       cycle or 63 cycles after their start)
   * - 13
     - With the descriptor queue nearly full the writer keeps frame B while
       A's record is still in the delay and not yet counted. B finds no
       slot at the committer, and rewinding B would put the write pointer
       under frame C, whose words are then overwritten while C leaves with
       a valid stamp.
     - high
     - The writer counts a descriptor from its decision to keep a frame, so
       the frames in the delay and those waiting for stamps are counted, a
       kept frame always finds a slot and only the writer drops frames.
       Assertions state that no descriptor or end record write finds its
       queue full.
     - ``fcs_desc_full`` and ``frame_out_min`` (64-entry descriptor queue),
       ``a_desc_write_room`` and ``a_desc_reserved`` in every test
   * - 14
     - A frame whose data fill two beats exactly ends with a terminate block
       that carries no byte, in a later word. A finishing stage built for 1
       to 32 bytes advances the state by a whole beat, and a good frame is
       flagged bad with its stamp invalid. A truncation at a multiple of 32
       bytes and a fault just after a full beat end in the same way.
     - medium
     - The finishing stages take 0 to 32 bytes, and 0 leaves the state as it
       stands.
     - ``frame_fcs`` (every length, ends alone after a full beat),
       ``fcs_positions`` (starts at all four block positions, no good frame
       flagged), ``fcs_trunc`` at 64 and 128 bytes, ``frame_out``
       (truncation at 64, 96 and 128 bytes)

6. Review of the RS-FEC receive addition
========================================

The plan of RS-FEC receive was read against the requirements and the whole
plan in the same way, with cases worked through the new mode and where it
meets the existing units. The plan was fixed as the following table gives
before the RS-FEC RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A lane returns from a loss a few bits out of phase, or slips while
       keeping its signal. With no sync header nothing drops its FEC lane
       lock, every codeword is uncorrectable and the port stays down. A mode
       change left marker locks of the old mode that blocked the map of
       FEC lanes 0 to 3 for four intervals.
     - high
     - The front end locks on the first full 48-bit match and searches
       again when ``lane_valid`` falls, when marker lock drops and, with
       BYPASS_IND clear, after three uncorrectable codewords in a row on the
       port. Marker lock confirms by the second marker or the fast rule. A
       mode change clears every lock of the port.
     - ``fec_lane_fault_recovery`` (1,000 blocks, also at +100 ppm),
       ``fec_lane_slip``, ``fec_uncorr_restart``, ``fec_mode_change``,
       ``lane_rx_fec`` (+100 and -100 ppm rows), ``marker_lock_fec``
   * - 16
     - Reverse transcoding looked up the kept type nibble in the plain-text
       table while the blocks are still scrambled, so about 5 in 16 control
       groups became error blocks and the rest decoded wrongly.
     - high
     - The descrambler, which holds the x^58 history, descrambles the kept
       nibble, restores the type and scrambles the removed nibble back into
       its history before it descrambles the rest (interface specification,
       section 10.3).
     - ``pcs_decode_fec`` (every control type first at each of the four
       places, with an independent transcoder and scrambler),
       ``fec_control_positions``
   * - 17
     - A deskew parity error flips a cycle bit of the chunk tag that a
       codeword carries for its stamps. The code cannot see it, the frame
       check passes, and a start in that codeword gets a stamp 39.7 ns off
       marked valid.
     - high
     - The parity mark of the tag-carrying chunk travels with every block
       of its codeword as ``bad`` and makes its starts invalid. A marker
       chunk with a parity error makes the offset set invalid.
     - ``fec_parity_tag``, ``fec_parity_marker``, ``fec_dec`` (``bad`` of
       every block), ``stamp`` (RS-FEC fault starts and marker parity)
   * - 18
     - A short prefix in the lane-domain marker search gives about one false
       hit per lane cycle, and with one candidate confirmed per cycle the
       marker at a high bit offset is hidden most of the time, so lock
       takes about 2.7 intervals.
     - medium
     - A 16-bit prefix (M0 and M1) against the four entries, and every hit
       of a word confirmed over 48 bits in the next cycle.
     - ``lane_rx_fec`` (lock at every bit offset), the recovery tests above,
       ``make synth-units`` (front end size and lane-clock slack)
   * - 19
     - The skew fault at the depth plus three entries, counted in 2.56 ns
       chunks, leaves 7.7 ns of margin while the front end, the dual-clock
       FIFO and the reader add about 3.3 chunks, so legal skew at the full
       depth faults the port.
     - medium
     - In RS-FEC mode the fault is raised only above 5D + 15 chunks, the
       same three blocks of time as in PCS mode.
     - ``deskew_fec`` and ``fec_deskew_limit`` at the depth and at the depth
       plus five blocks, depths 16, 64 and 128
   * - 20
     - Row 0 completes only 246 contiguous codeword bits, so a block can
       complete a row late and the last block of a codeword waited for the
       next codeword's first row.
     - low
     - The read side emits blocks as they complete, one per cycle, each
       with its own codeword's tags, and flushes a codeword's last block
       without waiting for the next codeword.
     - ``fec_back`` and ``fec_dec`` (codewords back to back and with gaps,
       clear and reset in mid-codeword), ``fec_dec_reset``

7. Review of the landed RS-FEC receive
======================================

The RS-FEC RTL, its tests and its known issues were read against the
specification after it landed. The following table lists the cases found,
their fixes and the runs that cover them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 7.1
     - A write of MARKER_INTERVAL while a port is aligned in RS-FEC mode
       reached marker lock, the deskew row counter and the front ends at
       different times, and the front ends kept their FEC lane lock. A
       value that is not a multiple of 4 put marker lock (interval x 5
       chunks) and the row counter (interval / 4 codewords) on different
       spacings.
     - high
     - The port registers its mode and its interval once, rounds the
       interval down to a multiple of 4 in RS-FEC mode, and restarts every
       unit with one pulse when either changes (interface specification,
       sections 4.2 and 10.2). FEC_STATUS.INTERVAL_ROUNDED shows a rounded
       value.
     - ``fec_interval_change`` (shorter and longer, 2 ports and 1 port at
       depth 128), ``fec_interval_round``, ``interval_change`` (PCS mode),
       ``marker_lock_fec``, ``deskew_fec``
   * - 7.2
     - The port formed one mode change pulse for the decoder, while the
       front ends, marker lock, deskew, the descrambler and the stamp
       calculator each detected the change again on their own register, so
       their views of the mode could differ by a cycle or more.
     - medium
     - Every unit takes the port's registered mode and its one restart
       pulse, and the local detectors are gone. The front ends carry the
       restart through their settings handshake and return the applied
       mode, which an assertion at the port compares with the port's mode
       outside 32 core cycles after a restart. Blocks formed before a lane
       applied the restart are discarded.
     - ``fec_mode_change``, ``lane_rx_fec`` (restart with the mode
       unchanged, two restarts close together), ``pcs_decode``, ``stamp``,
       the port assertions in every top-level test
   * - 7.3
     - At the top level the RS-FEC model sent only idle, start, terminate
       and error control blocks, so ordered sets and the other control
       types as the first control block of a transcoded block were checked
       by the descrambler's unit test only. The new test found that
       BLK_ERR_CNT counted decoder words holding error blocks rather than
       the blocks, in both modes.
     - medium
     - The model sends ordered sets, every accepted control type and the
       undecoded types at every position of a transcoded block, and the
       specification gives what each block does inside and outside a frame
       (section 4.2). BLK_ERR_CNT counts up to four error blocks per cycle.
     - ``fec_control_types`` (accepted and undecoded mixes, 1 and 2
       ports), ``control_types`` (PCS mode), ``pcs_decode``, ``regs``
   * - 7.4
     - The idle RS-FEC hardware tripled the Verilator time of every
       top-level test, so the one-port servo rows ran on a build without
       it, away from the default build that the servo targets name.
     - low
     - Constant field multiplies are bit matrices formed at elaboration,
       and the search, syndrome, solver and block cut form their next
       state inside their register enables. The servo rows run on the
       default build again.
     - the servo rows of the test list, ``fec_dec`` and ``fec_back``
       rows, equivalence proofs of the earlier and the new RTL for six of
       the nine changed modules (the regrouping, syndromes, solver, search,
       inverse and block cut)
