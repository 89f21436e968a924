4.1 Lane front end
------------------

``mtsu_lane_rx`` takes one SerDes receive lane, separates the five PCS lanes
that are bit-interleaved on it, finds the 66-bit block boundaries of each and
delivers the blocks of locked slots to the core clock domain. Every block
carries a tag that gives the lane word and bit at which its first sync-header
bit arrived. The unit is split into ``mtsu_lane_demux`` (word window and bit
demultiplexer), ``mtsu_lane_gearbox`` (gearbox, block lock, tags and error
counters) and the crossing logic in ``mtsu_lane_rx`` itself. Everything up to
the dual-clock FIFO runs on ``lane_clk``.

The following table lists the ports.

============== ====== ============== =========================================
Port           Dir    Clock          Description
============== ====== ============== =========================================
``lane_clk``   in     lane           Recovered lane clock (402.83 MHz)
``lane_rst_n`` in     async          Lane reset, active low
``lane_valid`` in     lane           CDR lock, a level
``lane_data``  in     lane           64 bits per cycle, bit 0 first on the wire
``lane_gray``  out    lane           Lane cycle count in Gray code, registered
``clk``        in     core           Core clock (575 MHz)
``rst_n``      in     core           Synchronized core reset, active low
``lane_cfg``   in     core           Block lock settings (``lane_cfg_t``)
``blk_valid``  out    core           Qualifies ``blk`` for one cycle
``blk``        out    core           Slot, tag and block (``lane_blk_t``)
``blk_lock``   out    core           Block lock of each slot
``hdr_err``    out    core           Sync-header errors of each slot, binary
============== ====== ============== =========================================

The parameter ``CFG`` is the build struct. The unit has no build option of
its own.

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
value, and once after every reset. The holding register is not written while
a request is in flight. The lane side synchronizes the request, samples the
held value, acknowledges and applies the new settings at the end of the
current window. The window end is a header boundary for every slot, so each
slot sees the change between two header checks. A change applies within
about ten lane cycles.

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
=================== ==================================== ======================================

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
ASAP7 (RVT cells, slow corner), before layout.

========================= ==============
Figure                    Value
========================= ==============
Cells                     7,990
Registers                 2,780
Area                      1,294 um^2
Worst lane-clock slack    +275 ps at 2.48 ns (gearbox stage)
========================= ==============

4.1.8 Verification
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
and a wrap of the cycle counter. The seed is chosen with ``+seed=N``.
