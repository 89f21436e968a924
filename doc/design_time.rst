4.5 Lane-time tracker
---------------------

``mtsu_lane_tracker`` estimates, for one physical lane, the time base at the
lane edge that set the last sampled lane cycle count, and the lane period. One
instance serves each physical lane.

The following table lists the ports.

============= ========= ======================================================
Port          Direction Meaning
============= ========= ======================================================
``trk_cfg``   in        Loop gains, residual threshold and settling count
``tb``        in        Time base from the time-of-day bus
``rate``      in        Applied rate word (ns per core cycle, 40 fraction bits)
``lane_gray`` in        Gray lane cycle count from the lane domain
``trk``       out       Estimate (``t_last``, ``c_last``, ``ui``) and status
``reacq``     out       One-cycle pulse when acquisition restarts
``gray_jump`` out       One-cycle pulse when a sample moved by more than one step
============= ========= ======================================================

Sampling
~~~~~~~~

The Gray count passes a two-stage ``mtsu_sync`` and is converted to binary.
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
and resets to 575 / 402.83203125. The period is P = F × ``rate``, computed
from F with 23 fraction bits and the rate with 31 fraction bits. Products
of single bytes are formed first and joined into bytes of F times halves of
the rate, which are paired into four partial products and summed in 16-bit
digits, six cycles from F to P. The rate word is registered on entry and
reaches P seven cycles after it changes on ``rate``. A change of the rate
word therefore rescales P without disturbing the fit. Because e is read
as cycles, the integral gain is scaled by 1 / ``rate`` (about 0.575).

The time base difference is taken from the low 24 bits of ``tb``, so the fit
follows the published time base exactly, including its truncation to 16
fraction bits.

Outputs
~~~~~~~

``trk`` is registered and describes one sample. ``t_last`` is E(k) + φ,
formed in three 24-bit segments with registered carries. ``c_last`` is the
sample's count, and ``ui`` is the period used for that sample divided by 64,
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
Offset −100 ppm                  5.4 ps       15.6 ps      19.1 fs
Rate word +50 ppm in mid-run     3.9 ps       11.0 ps      14.3 fs
================================ ============ ============ ===================

The testbench limits are 20 ps rms, 80 ps peak and 20 fs period error. The
period error is not checked for 16 cycles after a rate change, while the new
rate passes the multiply. The testbench also checks the recovery from a Gray
jump, a 100 µs stopped clock (no jump), a 100 µs lane reset and a core reset
in mid-run, each followed by a new fit within the same limits.

4.8 Time-of-day counter
-----------------------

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
published in cycle c + 27.

Steps
~~~~~

The time of day is the unstepped time plus an offset in seconds and
nanoseconds. A step is turned into a new offset by a sequencer that adds it
with a carry at 10^9. A negative step adds 10^9 − ns and the complement of
the seconds, so both signs share one path. The new offset and the epoch
increment apply together between two samples, so every published value
belongs wholly to one epoch, and ``tod.epoch`` advances by exactly one per
applied step. With the sequencer idle, the new epoch is published 31 cycles
after the cycle in which ``step_valid`` is high (33 for a negative step, 25
for a ``zstep_req`` alone).

A ``zstep_req`` applies the unchanged offset and advances the epoch only. A
``zstep_req`` that arrives while a step is pending or being computed is
merged into that step. Requests in one cycle share one step. A second
``step_valid`` must not arrive while an earlier one is still pending and the
sequencer is busy, which the step sequencer leaves at most 19 cycles after a
request.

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
ToD(n) < tick ≤ ToD(n + 1), where both values are taken in the second of
ToD(n) and the tick at 10^9 is the start of the next second. It is high in
the cycle in which ToD(n) is published. In that cycle ``pps_code`` is

   min(255, floor(((tick − ns(n)) · 2^16 − frac(n)) / ``delay_step``))

with ns(n) and frac(n) the published nanoseconds and 16-bit fraction, and it
holds until the next rise. ``pps_out`` falls at the first edge m for which the
integer nanoseconds of ``tod.tb`` (modulo 2^32) have advanced by at least
``tod_cfg.pps_width`` since edge n. The width must be at least 20 ns.

The next tick is found by a restoring division of the current nanoseconds by
the period, one bit every two cycles, after reset and after each nonzero
step. A tick that falls within 200 cycles after reset or after the first
sample of a stepped epoch may be skipped. The delay-line code comes from a
shift-and-subtract division over nine cycles, which the 16-cycle lead covers.

Verification
~~~~~~~~~~~~

The unit testbench checks, every cycle, the relation between time of day,
time base and steps, the fraction, the nanosecond range, monotonic time
within an epoch, every PPS rise against a tick and its code, and every pulse
width. It also checks every time-base increment against ``rate`` 28 cycles
earlier. It runs the rate clamp at both limits, the unstepped and the stepped
rollover, positive and negative steps with carry and borrow, zero steps alone
and merged, random steps, and a core reset in mid-run. Both simulators pass
it on several seeds.
