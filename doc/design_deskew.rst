4.3 Deskew buffers
------------------

``mtsu_deskew`` takes the four block streams of a port from marker lock,
stores every block in the ring of its PCS lane, aligns the 20 rings on one
marker round and reads them back a round at a time as five words in lane
order. It is split into ``mtsu_deskew_ring`` (pointers and occupancy of one
bank, four instances), ``mtsu_deskew_align`` (round window, alignment and
port faults) and ``mtsu_deskew_reader`` (read sequencer, round register,
word output and skew).

4.3.1 Storage
~~~~~~~~~~~~~

Each physical lane has its own ``mtsu_ram_1r1w`` bank, written only by that
lane and at most once per core cycle, so writes never compete. A bank holds
five rings, one per slot, of D + 8 entries each, where D is
``CFG.deskew_depth``. Ring s occupies addresses s(D + 8) to s(D + 8) + D + 7,
and its pointers wrap by comparison with the last address of the ring. The
following table gives the bank sizes of the tested builds.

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
a round can be taken every five cycles against one arriving every 7.36.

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

4.3.7 Enable and reset
~~~~~~~~~~~~~~~~~~~~~~

With ``enable`` low the port does not align, and an aligned port drops
``aligned`` without a fault. Blocks are still written, so the rings keep
their latest markers. The core reset clears all control state, including
the ring pointers, ages and the window. ``out_valid``, ``aligned`` and
``fault`` are low in reset and in the first cycle after it.

4.3.8 Ports
~~~~~~~~~~~

The ports of ``mtsu_deskew`` are listed in the following table.

=========== ====== ================ ========================================
Port        Dir    Type             Description
=========== ====== ================ ========================================
clk         in     logic            Core clock
rst_n       in     logic            Core reset, active low
enable      in     logic            Port enable
in_valid    in     logic [3:0]      Block valid per physical lane
in_blk      in     ml_blk_t [3:0]   Block, slot, tag and marker flag
map         in     ml_map_t [3:0]   Marker lock and lane number per slot
out_valid   out    logic            Word valid
out_ready   in     logic            Word accepted
out_word    out    dsk_word_t       Four blocks of a round in lane order
aligned     out    logic            Reader aligned
fault       out    logic            Port fault, one-cycle pulse
perr        out    logic            Parity error on a read, one-cycle pulse
skew        out    [19:0][7:0]      Depth of each lane less the smallest,
                                    last marker round
=========== ====== ================ ========================================
