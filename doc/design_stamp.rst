4.6 Stamp calculator
--------------------

``mtsu_stamp`` turns the tag of every start record into a time-of-day stamp.
It maps lane tags onto the time base with the tracker state of the lane that
carried them, removes the deskew offset of the start's PCS lane measured from
the last marker round, places the start at its position in the aggregate
stream, subtracts the port latency and asymmetry and converts the result to
time of day. One instance serves each port. It is split into
``mtsu_stamp_map`` (mapping multiply), ``mtsu_stamp_offsets`` (marker rounds
and the offset set), ``mtsu_stamp_convert`` (latency, asymmetry and time of
day) and ``mtsu_stamp_add`` (two-stage adder in 24-bit segments).

The following table lists the ports.

================= ========= =====================================================
Port              Direction Meaning
================= ========= =====================================================
``port_cfg``      in        ``latency`` and ``asym``, signed tb units
``tod``           in        Time-of-day triple and epoch
``trk[3:0]``      in        Tracker estimate and status of each physical lane
``trk_reacq``     in        Acquisition restart pulse of each tracker
``aligned``       in        Deskew alignment
``fault``         in        Port fault pulse
``start_valid``   in        Start record qualifier
``start``         in        Start record (``start_rec_t``)
``mrk_valid``     in        Marker word qualifier
``mrk``           in        One of the five words of a marker round
``stamp_valid``   out       Stamp qualifier
``stamp``         out       Stamp (``stamp_t``)
``zstep_req``     out       Request for a zero-size step of the time of day
``offsets_valid`` out       A complete offset set that is not invalid is held
``offset[19:0]``  out       Offset of each PCS lane in tb units, zero when cleared
``stamp_invalid`` out       Pulse with every stamp whose status is invalid
================= ========= =====================================================

4.6.1 Stamp definition
~~~~~~~~~~~~~~~~~~~~~~

All values below are integers in tb units (ns with 16 fraction bits) unless
stated. A tag (c, j) on physical lane p is mapped with that lane's tracker
state (``t_last``, ``c_last``, ``ui``) as

* n = (64 (``c_last`` − c) − j) mod 2^22, read as a signed 22-bit number,
* M = ``t_last`` − sign(n) ⌊\|n\| × ``ui`` / 2^24⌋ (mod 2^64).

M is the time of bit j of lane word c. A tag newer than ``c_last`` gives a
negative n and is extrapolated.

For a marker round with mapped marker times M_0 to M_19 (indexed by PCS lane),
the offset of lane k is O_k = M_k − min(M_0 .. M_19), formed from differences
taken modulo 2^32. The earliest marker belongs to the fastest physical lane,
so the offsets do not depend on which physical lane carries which PCS lane.

For a start on PCS lane k with mapped time M, the stamp in the time base is

  S = M − O_k + k × ``AGG_BLOCK_TB`` − ``latency`` − ``asym``.

S equals W(r) + k × 640 ps − ``latency`` − ``asym``, where W(r) is the
earliest time at which the first bit of any lane's block of the start's round
crossed the PMA.

With the triple (E, sec, ns, frac, epoch) named in section 4.6.4, the age is
A = E − S (mod 2^64, read signed) and R = ns × 2^16 + frac − A. The stamp is

* sec − 1 and R + 10^9 × 2^16 when R < 0,
* sec + 1 and R − 10^9 × 2^16 when R ≥ 10^9 × 2^16,
* sec and R otherwise,

with ``ns`` = R / 2^16, ``frac`` = R mod 2^16 and the epoch of the triple.
An age outside [−2^45, 2^45) (about ±0.54 s) makes the stamp invalid.
The stamp number is the start record's number.

4.6.2 Mapping
~~~~~~~~~~~~~

A start record is registered on arrival and enters the mapping pipeline in
the next cycle, where the tracker of its physical lane is sampled. Starts
always enter at once. Marker words are registered and queued (eight words),
and their tags enter one per cycle in PCS lane order in every cycle without a
start. The pipeline has eight stages: tracker sample, count n, magnitude,
twelve partial products of 11 by 6 bits, two carry-save stages and the
two-stage final add. The product is truncated to tb units.

4.6.3 Offset sets
~~~~~~~~~~~~~~~~~

A round is the sequence of tags of lanes 0 to 19 from words 0 to 4 in order.
Each mapped marker time is taken relative to lane 0 of its round, the running
minimum and the deepest marker depth are kept, and the status of the round
is the worst status of its tags. A tag is invalid when its tracker was not
acquired or its marker block had a parity error, and degraded when its
tracker was degraded. When lane 19 completes the round, each lane's offset
and coarse check are computed one lane per cycle, and the whole set then
replaces the one in force. A round that is broken (a word missing or out of
order) gives no set. While a round's last lane is in progress, further marker
words wait in the queue.

The coarse check of lane k passes when

  \|O_k − (d_max − d_k) × ``ROUND_TB``\| ≤ 4 × ``ROUND_TB`` (51.2 ns),

where d_k is the depth carried by lane k's marker and d_max the deepest of
the round. The depths and the offsets differ by the front end's latency
spread of about 1.7 blocks and one block of quantization, so legal skew
stays inside the tolerance. A start passes its depth check when its depth is
within 4 blocks of its lane's marker depth.

A clear event empties the set, discards the round in progress with its
queued marker words and tags in flight, and lasts until a complete new round
has been mapped. The clear events are a ``fault`` pulse, a change of
``aligned`` from the previous cycle and any ``trk_reacq`` pulse. After reset
``aligned`` is taken as low, so a high ``aligned`` in the first cycle counts
as a change. A marker word that arrives in the cycle of a clear belongs to
the next round.

4.6.4 Timing
~~~~~~~~~~~~

The following table gives the cycles, relative to a start record received in
cycle s, at which each input is used.

=================================================== ================
Event                                               Cycle
=================================================== ================
Tracker state sampled                               s + 1
Offset set read                                     s + 9
Time-of-day triple used for the conversion          s + 10
Stamp valid                                         s + 17
Clear events that make the stamp invalid            s to s + 16
=================================================== ================

Stamps therefore leave in start order, one per start record. A new offset set
is used by every start record received at least 64 cycles after the last
marker word of its round, plus one cycle for each start record received in
between, and by no start record received before that word.

4.6.5 Latency and asymmetry
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The applied ``latency`` and ``asym`` reset to zero. When ``port_cfg`` holds
values that differ from the last requested ones, ``zstep_req`` pulses in the
next cycle and the values become pending. They apply to every stamp converted
with a triple whose epoch first appeared on ``tod`` in or after the cycle in
which the new values were first present. Every stamp that uses new values is
therefore in a new epoch, and stamps within one epoch never decrease. No
drain of the pipeline is needed.

4.6.6 Status
~~~~~~~~~~~~

The following table gives the stamp status, checked from the top.

========== ==============================================================
Status     Condition
========== ==============================================================
invalid    Tracker not acquired, no set held, set invalid, coarse check
           of the lane failed, depth check failed, ``start.fault``, age out
           of range, or a clear event while the start was in flight
degraded   Tracker degraded or set degraded
valid      Otherwise
========== ==============================================================

4.6.7 Implementation results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives synthesis results for ASAP7 at the slow corner and
a 1.739 ns clock, with ideal clocks.

========================= ===============
Quantity                  Value
========================= ===============
Cells                     20,272
Area                      3,600 µm²
Worst setup slack         +34 ps
Worst hold slack (fast)   +22 ps
========================= ===============

4.6.8 Unit test
~~~~~~~~~~~~~~~

``dv/unit/tb_stamp.sv`` drives four lane clocks at +87 ppm with known phases,
an exact tracker model, 20 PCS lanes with random skew up to 64 blocks and a
time-of-day model with steps. It computes every expected stamp in real
arithmetic from section 4.6.1 and compares it within 131 tb units (2 ps).
It covers a start in the first cycle after each reset, a core reset in
mid-traffic, latency and asymmetry changes under heavy traffic, time steps
between start and conversion, a seconds rollover with borrow and, with a
negative latency, with carry, a degraded and an unacquired tracker, every
clear event, a marker parity error, a failed coarse check, a failed depth
check, a start fault, a negative count, an age out of range, two marker
rounds in a row and a second lane assignment. The largest error seen was
3 tb units (46 fs), over every seed run in both simulators and in runs from a
random initial state.
