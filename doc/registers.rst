5.1 Register port
-----------------

The registers are reached through one AXI4-Lite slave with 32-bit data and
a 16-bit byte address. The address space is split into 4 KiB pages. The
global page starts at 0x0000 and port p has its page at 0x1000 x (p + 1), so
ports 0 to 3 sit at 0x1000, 0x2000, 0x3000 and 0x4000. Every register is one
32-bit word at an offset that is a multiple of four. Address bits 1:0 are
ignored, and AWPROT and ARPROT are not checked.

The slave accepts the write address and the write data in either order or
in the same cycle. It takes one read and one write per cycle when the
response channels are ready, and it holds BVALID, BRESP, RVALID, RDATA and
RRESP stable while BREADY or RREADY is low. These five outputs are driven
directly from registers. Its timing is given in the following table.

=============================== ===================================================
Item                            Value
=============================== ===================================================
Write buffering                 2 addresses, 2 data words, 2 responses
Read buffering                  5 reads in flight including the response buffer
Write takes effect              Core edge ending the cycle after the later of the
                                AW and W handshakes, or later while 2 write
                                responses wait for BREADY
BVALID                          2 cycles after the later of the AW and W handshakes
Read samples its register       Cycle after the AR handshake
RVALID                          3 cycles after the AR handshake
=============================== ===================================================

Each byte of a register is written only when its WSTRB bit is set. A write
to a read-only register or to a read-only field has no effect and responds
OKAY. Reserved bits read as zero and ignore writes. An address that no
register of section 5.3 or 5.4 occupies is unmapped. This includes every
address at or above 0x1000 x (P + 1), where P is the port count of the
build. An unmapped access responds SLVERR, a read of it returns zero, and a
write to it has no effect. A write of one to STEP_CTRL.ISSUE while
STEP_CTRL.BUSY is set is also refused with SLVERR (section 5.6).

5.2 Shadowed configuration
--------------------------

Configuration registers are shadow registers in the register block. Each
unit takes the new value at its own safe boundary, so a register reads back
its new value before the unit has applied it. The following table lists the
boundaries.

=============================== ===================================================
Registers                       Applied
=============================== ===================================================
LANE_LOCK                       Crosses to each lane clock by handshake and applies
                                at the next block boundary of that lane
MARKER_n                        At the next block checked by marker lock
MARKER_INTERVAL                 By every port two core edges after the write,
                                which restarts a port whose interval changes
                                (interface specification, section 4.2)
TRK_LOOP, TRK_SETTLE            At the next tracker update
RATE_HI, NOMINAL_HI, RATE_LIMIT In the applied rate 32 core edges after the write
                                (section 7.1)
REF_PERIOD                      At the end of a tick search of the PPS output,
                                59 edges after the write when no step is near it
                                (section 7.4.3). The reference capture takes it at
                                once.
PPS_WIDTH, DELAY_STEP           For each PPS pulse, the value after the edge 14
                                edges before its rise (section 7.4.1)
PORT_CTRL, MAX_LEN              At the next frame boundary of the port
LATENCY, ASYM                   In the stamp conversion stage together with a step
                                of size zero, so stamps that use the new value
                                carry a new epoch
=============================== ===================================================

The rate and the nominal rate are 44-bit values in two registers each. A
write to the low register is held in a staging register and does not change
the value read back. A write to the high register applies the high word
together with the staged low word in one cycle, so the time-of-day counter
never sees half of a new rate. LATENCY and ASYM are separate registers, and
writing both causes up to two zero-size steps.

5.3 Global page
---------------

The following table lists the registers of the global page. Access RO is
read-only, RW is read and write, W1C bits are cleared by writing one, and RC
registers capture other registers when read.

====== ================= ====== ============ ====================================================
Offset Name              Access Reset        Fields
====== ================= ====== ============ ====================================================
0x000  ID                RO     0x4D545355   31:0 block identifier ("MTSU")
0x004  VERSION           RO     0x00010000   31:16 major, 15:0 minor
0x008  BUILD0            RO     build        2:0 PORTS, 15:8 DESKEW_DEPTH (blocks)
0x00C  BUILD1            RO     build        15:0 FRAME_WORDS, 31:16 DESC_DEPTH
0x010  IRQ_STATUS        W1C    0x00000000   Interrupt status, section 5.5
0x014  IRQ_MASK          RW     0x00000000   Interrupt enables, same layout as IRQ_STATUS
0x018  REF_IRQ_STATUS    W1C    0x00000000   Reference and servo interrupt status, section 5.5
0x01C  REF_IRQ_MASK      RW     0x00000000   Enables, same layout as REF_IRQ_STATUS
0x020  LANE_LOCK         RW     0x00401040   7:0 LOCK_GOOD, 15:8 LOCK_BAD, 25:16 LOCK_WINDOW
0x024  MARKER_INTERVAL   RW     0x00004000   15:0 blocks per PCS lane between markers
0x030  TRK_LOOP          RW     0x199A1409   4:0 KP_SHIFT, 12:8 KI_SHIFT, 31:16 RESID_THRESH
0x034  TRK_SETTLE        RW     0x00004000   19:0 settling count
0x040  RATE_LO           RW     0x37A6F4DF   31:0 rate word bits 31:0, staged
0x044  RATE_HI           RW     0x000001BD   11:0 rate word bits 43:32, applies the rate
0x048  NOMINAL_LO        RW     0x37A6F4DF   31:0 nominal rate bits 31:0, staged
0x04C  NOMINAL_HI        RW     0x000001BD   11:0 nominal rate bits 43:32, applies it
0x050  RATE_LIMIT        RW     0x0B65C6D6   31:0 rate limit (ns per cycle, 40 fraction bits)
0x054  REF_PERIOD        RW     0x3B9ACA00   29:0 reference period (ns), divides 10^9
0x058  PPS_WIDTH         RW     0x000186A0   29:0 PPS output width (ns), 20 or more
0x05C  DELAY_STEP        RW     0x0000028F   15:0 delay-line step (ns, 16 fraction bits)
0x060  APPLIED_LO        RC     live         31:0 applied rate bits 31:0, captures APPLIED_HI
0x064  APPLIED_HI        RO     0x00000000   11:0 applied rate bits 43:32, as captured
0x070  SNAP_NS           RC     0x00000000   29:0 nanoseconds, captures the snapshot
0x074  SNAP_FRAC_EPOCH   RO     0x00000000   15:0 fraction, 31:16 epoch
0x078  SNAP_SEC_LO       RO     0x00000000   31:0 seconds bits 31:0
0x07C  SNAP_SEC_HI       RO     0x00000000   15:0 seconds bits 47:32
0x080  SNAP_TB_LO        RO     0x00000000   31:0 time base bits 31:0
0x084  SNAP_TB_HI        RO     0x00000000   31:0 time base bits 63:32
0x090  STEP_NS           RW     0x00000000   29:0 step nanoseconds (below 10^9)
0x094  STEP_SEC_LO       RW     0x00000000   31:0 step seconds bits 31:0
0x098  STEP_SEC_HI       RW     0x00000000   15:0 step seconds bits 47:32
0x09C  STEP_CTRL         RW     0x00000000   0 ISSUE (write only), 1 NEG, 31 BUSY (read only)
0x100  MARKER_0 to       RW     0x00000000   7:0 M0, 15:8 M1, 23:16 M2 of PCS lane n, at
       MARKER_19                             0x100 + 4n
0x200  SERVO_*                                Servo registers, section 5.9
0x300  REF_*, PPS_*,                          Reference capture registers, section 5.9
       MBX_*
====== ================= ====== ============ ====================================================

The rate words are nanoseconds per core cycle with 40 fraction bits, and
the reset values of RATE and NOMINAL are the nominal rate at 575 MHz. BUILD0
and BUILD1 give the build parameters. APPLIED_LO and APPLIED_HI show the rate
word that the time-of-day counter applies after its clamp, and section 7.1
gives the edge at which a read shows a new rate. A read of APPLIED_LO
captures the high bits of the same rate word for APPLIED_HI, which reads
zero until the first read of APPLIED_LO after the core reset. The snapshot
registers are described in section 5.6.

5.4 Port page
-------------

The following table lists the registers of the page of port p, at offsets
from 0x1000 x (p + 1). Slot index i = 5l + s names slot s (0 to 4) of
physical lane l (0 to 3), and PCS lane index k runs from 0 to 19.

====== ================= ====== ============ ====================================================
Offset Name              Access Reset        Fields
====== ================= ====== ============ ====================================================
0x000  PORT_CTRL         RW     0x00000000   0 ENABLE
0x004  MAX_LEN           RW     0x00002580   13:0 maximum frame length (bytes)
0x008  LATENCY           RW     0x00000000   31:0 signed ns, 16 fraction bits
0x00C  ASYM              RW     0x00000000   31:0 signed ns, 16 fraction bits
0x010  FEC_CTRL          RW     0x00000000   0 ENABLE (RS-FEC mode), 1 BYPASS_CORR, 2 BYPASS_IND,
                                             a lane setting (interface specification, 10.1)
0x014  FEC_STATUS        RO     live         0 MODE (applied), 4:1 FEC lane lock of physical
                                             lane l at bit l + 1, 12:5 FEC lane of physical lane
                                             l at bits 2l+6:2l+5, 13 ALIGNED in RS-FEC mode,
                                             14 INTERVAL_ROUNDED (RS-FEC mode and
                                             MARKER_INTERVAL bits 1:0 not zero)
0x020  PORT_STATUS       RO     live         0 ALIGNED, 1 OFFSETS_VALID, 7:4 TRK_ACQUIRED
                                             (one per lane), 11:8 TRK_DEGRADED (one per lane)
0x024  BLOCK_LOCK        RO     live         19:0 block lock of slot i at bit i
0x028  MARKER_LOCK       RO     live         19:0 marker lock of slot i at bit i
0x030  SLOT_LANE_l       RO     live         PCS lane number of slot s of lane l at bits
       (l = 0 to 3)                          5s+4:5s, at 0x030 + 4l
0x040  SKEW_j            RO     live         skew of PCS lane 4j + m in blocks at bits 8m+7:8m,
       (j = 0 to 4)                          at 0x040 + 4j
0x080  OFFSET_k          RO     live         31:0 deskew offset of PCS lane k (core cycles
       (k = 0 to 19)                         times the nominal period, ns with 16 fraction
                                             bits), at 0x080 + 4k
0x100  HDR_ERR_i         RO     0x00000000   15:0 sync-header errors of slot i, at 0x100 + 4i
0x180  MISMATCH_i        RO     0x00000000   marker mismatches of slot i, at 0x180 + 4i
0x200  GRAY_JUMP_l       RO     0x00000000   Gray jumps of the tracker of lane l, at 0x200 + 4l
0x240  FAULT_CNT         RO     0x00000000   port faults
0x244  BLK_ERR_CNT       RO     0x00000000   error blocks outside frames
0x248  FRAME_CNT         RO     0x00000000   frames delivered
0x24C  FRAME_ERR_CNT     RO     0x00000000   frames ended with an error (counted as they are
                                             stored, so not for a parity error found at read)
0x250  DROP_CNT          RO     0x00000000   frames dropped
0x254  CANCEL_CNT        RO     0x00000000   frames cancelled
0x258  TRUNC_CNT         RO     0x00000000   frames truncated
0x25C  RESYNC_CNT        RO     0x00000000   stamp and frame resynchronizations
0x260  PERR_CNT          RO     0x00000000   core cycles in which a read of the deskew
                                             storage (one block of each lane) or of the
                                             frame buffer (one beat) finds a parity error,
                                             counted once when both do
0x264  STAMP_INV_CNT     RO     0x00000000   stamps issued with status invalid by the stamp
                                             calculator (not those set invalid by the FCS check)
0x268  FCS_ERR_CNT       RO     0x00000000   frames that failed the FCS check
0x270  FEC_CORR_CNT      RO     0x00000000   codewords corrected
0x274  FEC_UNCORR_CNT    RO     0x00000000   codewords uncorrectable
0x280  FEC_SYM_CNT_x     RO     0x00000000   symbols corrected on FEC lane x, at 0x280 + 4x
       (x = 0 to 3)
====== ================= ====== ============ ====================================================

Status registers marked live show the state of the port in the cycle after
the AR handshake. MARKER_LOCK and SLOT_LANE_l together give the slot to lane
map, and a lane number is meaningful only while its slot is in marker lock.
The counters from MISMATCH_i on are 32 bits wide, count one per event and
wrap from 0xFFFFFFFF to zero. They are cleared only by the core reset.
HDR_ERR_i shows the 16-bit count that the lane front end keeps in its lane
clock domain, zero-extended, so it wraps at 0xFFFF. It is cleared by a reset
of its lane, and it reaches the register a few core cycles after the error.

5.5 Interrupts
--------------

IRQ_STATUS holds eight sources for each port, at bits 8p to 8p + 7 for port
p, as listed in the following table. Bits of ports that are not built, and
bits 8p + 6 and 8p + 7 in a build without the RS-FEC hardware, read as zero,
and IRQ_MASK has the same layout.

====== ============ =============================================================
Bit    Name         Set by
====== ============ =============================================================
8p+0   FAULT        A port fault
8p+1   DROP         A dropped frame
8p+2   PERR         A parity error
8p+3   GRAY         A Gray jump on any lane of the port
8p+4   RESYNC       A stamp and frame resynchronization
8p+5   FCS          A frame that failed the FCS check
8p+6   UNCORR       An uncorrectable codeword
8p+7   FEC_ALIGN    A loss of alignment in RS-FEC mode
====== ============ =============================================================

REF_IRQ_STATUS holds the sources of the reference capture unit and the
servo, listed in the following table. REF_IRQ_MASK has the same layout.

====== ============ =============================================================
Bit    Name         Set by
====== ============ =============================================================
0      ACCEPT       A PPS pulse accepted
1      MISSING      A PPS pulse missing
2      EARLY        A PPS pulse outside the acceptance window
3      GLITCH       A PPS glitch
4      REANCHOR     The PPS anchor moved to a run of early pulses
5      MBX_ACCEPT   A mailbox commit accepted
6      MBX_REJECT   A mailbox commit rejected
7      CAL_DONE     A calibration completed
8      SERVO_STEP   A servo step issued
9      HOLD_ENTER   The servo entered holdover
10     HOLD_LEAVE   The servo left holdover
====== ============ =============================================================

An event pulse in cycle e sets its status bit from cycle e + 2, and the bit
stays set until software writes one to it. Writing zero has no effect.
``irq`` is high while any bit of IRQ_STATUS or REF_IRQ_STATUS and the same
bit of its mask register are both set. It is driven from a register and follows a change of either of
them by one cycle, so an enabled event in cycle e raises ``irq`` from cycle
e + 3.

5.6 Snapshot and step
---------------------

A read of SNAP_NS captures, in one cycle, the time of day (seconds,
nanoseconds and fraction), the epoch and the time base from the cycle in
which its read address is accepted. It returns the captured nanoseconds,
and SNAP_FRAC_EPOCH, SNAP_SEC_LO, SNAP_SEC_HI, SNAP_TB_LO and SNAP_TB_HI
return the rest of the captured copy until the next read of SNAP_NS. Reads
of those registers capture nothing.

A step is set up in STEP_NS, STEP_SEC_LO and STEP_SEC_HI. A write to
STEP_CTRL with ISSUE set copies the three registers and NEG (from the same
write) into the step request and raises ``step_valid`` for exactly one
cycle, the cycle after the write takes effect. NEG set subtracts the amount
from the time of day. The step registers may be rewritten at once, because
the request holds its own copy. STEP_CTRL.BUSY is set for 64 cycles from
the cycle of the pulse, and a write of ISSUE while it is set is refused with
SLVERR and changes nothing. ISSUE reads as zero. The stepped time first
appears 59 core edges after the edge at which the ISSUE write takes effect
(section 7.2), for every ISSUE write accepted after the release of the core
reset, so BUSY covers each step from its request to its landing and a read
whose address is accepted once BUSY has cleared sees it. The time-of-day
counter holds each step until the PPS output has the ticks of the new time
(section 7.4.3), which sets this latency. A step also takes the value of
REF_PERIOD in force after the edge of its request for its ticks.

The servo requests its steps from the same step logic (section 8.7). A
waiting servo step is issued in the first cycle in which BUSY is clear and
no software step takes effect. Its ``step_valid`` pulse follows in the next
cycle, and it sets BUSY for the same 64 cycles as a software step, so a
software ISSUE in that time is refused with SLVERR. A software step that
takes effect in the cycle in which a servo step would be issued is issued
instead, and the servo step is cancelled. SERVO_STEP_CNT and the SERVO_STEP
interrupt count servo steps when they are issued, so a cancelled servo step
is not counted.

5.7 Concurrent requests
-----------------------

Reads and writes travel on independent channels, so their order follows
from the cycles in which they take effect (section 5.1). The following table
gives the outcome where two requests meet on one register or resource.

================================================= ==============================================
Case                                              Outcome
================================================= ==============================================
Event and AR handshake of a read of its counter   The read returns the value before the event.
in one cycle                                      An event one cycle earlier is included.
Event and the later of the AW and W handshakes    The event wins and the status bit stays set.
of a write of one to its IRQ_STATUS bit in one
cycle
Read and write of one register in flight          A read whose AR handshake is in the same cycle
together                                          as the later write handshake, or earlier,
                                                  returns the old value. A read accepted after the
                                                  write takes effect returns the new value. A
                                                  read never returns a mix of old and new bytes.
SNAP_NS read in a cycle in which a step is        The snapshot is coherent. It holds either the
applied                                           time before the step with the old epoch, or the
                                                  stepped time with the new epoch.
Write of ISSUE while the previous step is         Refused with SLVERR while BUSY is set. The
pending                                           pending step is not affected.
Write of REF_PERIOD and a step within 43 cycles   The step keeps its latency. Which period its
cycles of each other                              ticks have, and when the new period takes
                                                  effect, is given in section 7.4.3.
Access in the first cycle in which the ready      Accepted in that cycle. It sees reset values,
signals can be high after the core reset          and a write takes effect normally.
Reads of SNAP_NS from two requests in flight      Each read captures its own cycle, and the later
                                                  capture overwrites the earlier one.
Write of ISSUE taking effect in the first cycle   The software step is issued and the servo step
in which a waiting servo step could be issued     is cancelled.
Reads of an RC low word and its high word         The high word returns the copy captured by the
                                                  latest read of the low word.
================================================= ==============================================

Software that needs a write to be in effect before a read waits for the
write response. Two reads of the snapshot by different software threads
must be serialized, because the captured copy is shared.

5.8 Reset
---------

While the core reset is asserted AWREADY, WREADY and ARREADY are low, no
response is pending, ``step_valid`` and ``irq`` are low, and every register
holds its reset value. The configuration outputs carry the reset values of
the tables above from the start of the reset, so units leaving reset see
them at once. A lane reset does not affect the register block, except that
the HDR_ERR_i counts of that lane restart from zero.

5.9 Reference capture and servo
-------------------------------

The following table lists the registers of the reference capture unit and
the servo in the global page. Section 8 of this specification gives their
function. Thresholds, windows and times are unsigned nanoseconds. Offsets
are signed 48-bit values in nanoseconds with 16 fraction bits, and the
frequency term and adjustment are signed 48-bit values in rate-word units.
A read of a register marked RC returns its low word and captures the high
word of the same cycle for the register that follows it.

====== ===================== ====== ============ ================================================
Offset Name                  Access Reset        Fields
====== ===================== ====== ============ ================================================
0x200  SERVO_CTRL            RW     0x00000000   0 EN, 1 SRC (0 PPS, 1 mailbox)
0x204  SERVO_KP              RW     0x0000053A   31:0 proportional gain, kp x 2^40 / interval
                                                 cycles (reset: kp 0.7 at 1 s)
0x208  SERVO_KI              RW     0x0000023E   31:0 integral gain, same scale (ki 0.3 at 1 s)
0x20C  SERVO_SLOPE_GAIN      RW     0x000003BC   31:0 2^40 / ((N - 1) x interval cycles)
0x210  SERVO_STEP_THRESH     RW     0x000003E8   31:0 step threshold (ns)
0x214  SERVO_STEP_COUNT      RW     0x00000003   3:0 N, samples over the threshold (2 to 15)
0x218  SERVO_OUTLIER_THRESH  RW     0x00000000   31:0 outlier threshold (ns), zero disables
0x21C  SERVO_OUTLIER_COUNT   RW     0x00000003   3:0 M, agreeing samples accepted (2 to 15)
0x220  SERVO_INTERVAL        RW     0x3B9ACA00   31:0 update interval (ns), 10^4 to 4 x 10^9
                                                 and a whole multiple of REF_PERIOD with PPS
0x224  SERVO_HOLDOVER        RW     0xB2D05E00   31:0 holdover timeout (ns)
0x230  SERVO_STATUS          RO     0x00000000   1:0 STATE (0 off, 1 track, 2 step run,
                                                 3 holdover), 7:4 step run count, 11:8 outlier
                                                 run count, 16 STEP_WAIT
0x234  SERVO_OFS_LO          RC     0x00000000   31:0 offset of the last used sample
0x238  SERVO_OFS_HI          RO     0x00000000   15:0 offset bits 47:32, as captured
0x23C  SERVO_FREQ_LO         RC     0x00000000   31:0 frequency term F
0x240  SERVO_FREQ_HI         RO     0x00000000   15:0 F bits 47:32, as captured
0x244  SERVO_ADJ_LO          RC     0x00000000   31:0 applied adjustment clamp(F + P)
0x248  SERVO_ADJ_HI          RO     0x00000000   15:0 adjustment bits 47:32, as captured
0x250  SERVO_UPDATE_CNT      RO     0x00000000   used samples
0x254  SERVO_STEP_CNT        RO     0x00000000   servo steps issued
0x258  SERVO_OUTLIER_CNT     RO     0x00000000   samples rejected as outliers
0x25C  SERVO_HOLD_CNT        RO     0x00000000   holdover entries
0x260  SERVO_STALE_CNT       RO     0x00000000   stale samples discarded (section 8.7)
0x300  REF_CTRL              RW     0x000C0000   0 PPS_EN, 8 CAL_START (write only), 9 CAL_ABORT
                                                 (write only), 20:16 CAL_LOG2 (8 to 16)
0x304  PPS_WINDOW            RW     0x00030D40   31:0 acceptance half-width (ns)
0x308  PPS_MIN_WIDTH         RW     0x00000064   31:0 minimum pulse width (ns)
0x30C  PPS_GUARD             RW     0x000003E8   31:0 guard time (ns), at least PPS_MIN_WIDTH
0x310  PPS_REANCHOR          RW     0x00000003   3:0 K, early pulses that move the anchor (2 to 15)
0x314  REF_STATUS            RO     0x00000000   0 ANCHORED, 1 CAL_BUSY, 2 CAL_VALID, 7:4 early run
                                                 count, 15:8 code of the last rising edge
0x318  PPS_OFS_LO            RC     0x00000000   31:0 offset of the last accepted pulse
0x31C  PPS_OFS_HI            RO     0x00000000   15:0 offset bits 47:32, as captured
0x320  PPS_TB_LO             RC     0x00000000   31:0 captured instant C of the last accepted
                                                 pulse on the time base
0x324  PPS_TB_HI             RO     0x00000000   31:0 bits 63:32, as captured
0x330  MBX_CTRL              RW     0x00000000   0 EN
0x334  MBX_OFS_LO            RW     0x00000000   31:0 offset bits 31:0
0x338  MBX_OFS_HI            RW     0x00000000   15:0 offset bits 47:32
0x33C  MBX_SEQ               RW     0x00000000   15:0 sequence number, a write commits the offset
0x340  ACCEPT_CNT            RO     0x00000000   PPS pulses accepted
0x344  MISSING_CNT           RO     0x00000000   PPS pulses missing
0x348  EARLY_CNT             RO     0x00000000   PPS pulses early
0x34C  GLITCH_CNT            RO     0x00000000   PPS glitches
0x350  REANCHOR_CNT          RO     0x00000000   anchor moves
0x354  MBX_ACCEPT_CNT        RO     0x00000000   mailbox commits accepted
0x358  MBX_REJECT_CNT        RO     0x00000000   mailbox commits rejected
0x35C  MBX_OVERWRITE_CNT     RO     0x00000000   accepted commits replaced before the servo took them
0x360  CAL_DONE_CNT          RO     0x00000000   calibrations completed
====== ===================== ====== ============ ================================================

The reset gains suit a 1 s update interval. A write to any register of this
table other than REF_CTRL.CAL_START, CAL_ABORT and MBX_SEQ reaches its unit
at its next idle cycle (section 8.6). Counters are 32 bits, count one per
event and wrap, as in the port page. CAL_START and CAL_ABORT written in one
write start a calibration. REF_CTRL.CAL_LOG2 values outside 8 to 16 are
held at the nearer end of the range.
