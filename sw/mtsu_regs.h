/* ==========================================================================
 * mtsu_regs.h : Melfi-TSU register map
 * ========================================================================== */

#ifndef MTSU_REGS_H
#define MTSU_REGS_H

/* ==========================================================================
 * Pages
 * ========================================================================== */

#define MTSU_GLOBAL_BASE             0x0000u
#define MTSU_PORT_STRIDE             0x1000u
#define MTSU_PORT_BASE(p)            (MTSU_PORT_STRIDE * ((unsigned)(p) + 1u))
#define MTSU_MAX_PORTS               4u

/* ==========================================================================
 * Global page
 * ========================================================================== */

#define MTSU_ID                      0x000u
#define MTSU_VERSION                 0x004u
#define MTSU_BUILD0                  0x008u
#define MTSU_BUILD1                  0x00Cu
#define MTSU_IRQ_STATUS              0x010u
#define MTSU_IRQ_MASK                0x014u
#define MTSU_LANE_LOCK               0x020u
#define MTSU_MARKER_INTERVAL         0x024u
#define MTSU_TRK_LOOP                0x030u
#define MTSU_TRK_SETTLE              0x034u
#define MTSU_RATE_LO                 0x040u
#define MTSU_RATE_HI                 0x044u
#define MTSU_NOMINAL_LO              0x048u
#define MTSU_NOMINAL_HI              0x04Cu
#define MTSU_RATE_LIMIT              0x050u
#define MTSU_REF_PERIOD              0x054u
#define MTSU_PPS_WIDTH               0x058u
#define MTSU_DELAY_STEP              0x05Cu
#define MTSU_APPLIED_LO              0x060u
#define MTSU_APPLIED_HI              0x064u
#define MTSU_SNAP_NS                 0x070u
#define MTSU_SNAP_FRAC_EPOCH         0x074u
#define MTSU_SNAP_SEC_LO             0x078u
#define MTSU_SNAP_SEC_HI             0x07Cu
#define MTSU_SNAP_TB_LO              0x080u
#define MTSU_SNAP_TB_HI              0x084u
#define MTSU_STEP_NS                 0x090u
#define MTSU_STEP_SEC_LO             0x094u
#define MTSU_STEP_SEC_HI             0x098u
#define MTSU_STEP_CTRL               0x09Cu
#define MTSU_MARKER(n)               (0x100u + 4u * (unsigned)(n))
#define MTSU_MARKER_COUNT            20u

/* identification */
#define MTSU_ID_VALUE                0x4D545355u
#define MTSU_VERSION_MAJOR_MASK      0xFFFF0000u
#define MTSU_VERSION_MAJOR_SHIFT     16u
#define MTSU_VERSION_MINOR_MASK      0x0000FFFFu
#define MTSU_VERSION_MINOR_SHIFT     0u

/* build parameters */
#define MTSU_BUILD0_PORTS_MASK       0x00000007u
#define MTSU_BUILD0_PORTS_SHIFT      0u
#define MTSU_BUILD0_DESKEW_MASK      0x0000FF00u
#define MTSU_BUILD0_DESKEW_SHIFT     8u
#define MTSU_BUILD1_FRAME_WORDS_MASK 0x0000FFFFu
#define MTSU_BUILD1_FRAME_WORDS_SHIFT 0u
#define MTSU_BUILD1_DESC_DEPTH_MASK  0xFFFF0000u
#define MTSU_BUILD1_DESC_DEPTH_SHIFT 16u

/* interrupt status and mask, five sources per port */
#define MTSU_IRQ_PORT_SHIFT(p)       (8u * (unsigned)(p))
#define MTSU_IRQ_FAULT               0x01u
#define MTSU_IRQ_DROP                0x02u
#define MTSU_IRQ_PERR                0x04u
#define MTSU_IRQ_GRAY                0x08u
#define MTSU_IRQ_RESYNC              0x10u
#define MTSU_IRQ_PORT_MASK           0x1Fu
#define MTSU_IRQ_BIT(p, src)         ((unsigned)(src) << MTSU_IRQ_PORT_SHIFT(p))

/* block lock thresholds */
#define MTSU_LANE_LOCK_GOOD_MASK     0x000000FFu
#define MTSU_LANE_LOCK_GOOD_SHIFT    0u
#define MTSU_LANE_LOCK_BAD_MASK      0x0000FF00u
#define MTSU_LANE_LOCK_BAD_SHIFT     8u
#define MTSU_LANE_LOCK_WINDOW_MASK   0x03FF0000u
#define MTSU_LANE_LOCK_WINDOW_SHIFT  16u

#define MTSU_MARKER_INTERVAL_MASK    0x0000FFFFu

/* tracker loop */
#define MTSU_TRK_LOOP_KP_MASK        0x0000001Fu
#define MTSU_TRK_LOOP_KP_SHIFT       0u
#define MTSU_TRK_LOOP_KI_MASK        0x00001F00u
#define MTSU_TRK_LOOP_KI_SHIFT       8u
#define MTSU_TRK_LOOP_RESID_MASK     0xFFFF0000u
#define MTSU_TRK_LOOP_RESID_SHIFT    16u
#define MTSU_TRK_SETTLE_MASK         0x000FFFFFu

/* time of day settings */
#define MTSU_RATE_HI_MASK            0x00000FFFu
#define MTSU_REF_PERIOD_MASK         0x3FFFFFFFu
#define MTSU_PPS_WIDTH_MASK          0x3FFFFFFFu
#define MTSU_DELAY_STEP_MASK         0x0000FFFFu
#define MTSU_RATE_FRAC_BITS          40u

/* snapshot */
#define MTSU_SNAP_NS_MASK            0x3FFFFFFFu
#define MTSU_SNAP_FRAC_MASK          0x0000FFFFu
#define MTSU_SNAP_FRAC_SHIFT         0u
#define MTSU_SNAP_EPOCH_MASK         0xFFFF0000u
#define MTSU_SNAP_EPOCH_SHIFT        16u
#define MTSU_SNAP_SEC_HI_MASK        0x0000FFFFu

/* step request */
#define MTSU_STEP_NS_MASK            0x3FFFFFFFu
#define MTSU_STEP_SEC_HI_MASK        0x0000FFFFu
#define MTSU_STEP_CTRL_ISSUE         0x00000001u
#define MTSU_STEP_CTRL_NEG           0x00000002u
#define MTSU_STEP_CTRL_BUSY          0x80000000u

/* marker table entry */
#define MTSU_MARKER_M0_MASK          0x000000FFu
#define MTSU_MARKER_M0_SHIFT         0u
#define MTSU_MARKER_M1_MASK          0x0000FF00u
#define MTSU_MARKER_M1_SHIFT         8u
#define MTSU_MARKER_M2_MASK          0x00FF0000u
#define MTSU_MARKER_M2_SHIFT         16u

/* ==========================================================================
 * Port page, offsets from MTSU_PORT_BASE(p)
 * ========================================================================== */

#define MTSU_PORT_CTRL               0x000u
#define MTSU_PORT_MAX_LEN            0x004u
#define MTSU_PORT_LATENCY            0x008u
#define MTSU_PORT_ASYM               0x00Cu
#define MTSU_PORT_STATUS             0x020u
#define MTSU_PORT_BLOCK_LOCK         0x024u
#define MTSU_PORT_MARKER_LOCK        0x028u
#define MTSU_PORT_SLOT_LANE(l)       (0x030u + 4u * (unsigned)(l))
#define MTSU_PORT_SKEW(j)            (0x040u + 4u * (unsigned)(j))
#define MTSU_PORT_OFFSET(k)          (0x080u + 4u * (unsigned)(k))
#define MTSU_PORT_HDR_ERR(i)         (0x100u + 4u * (unsigned)(i))
#define MTSU_PORT_MISMATCH(i)        (0x180u + 4u * (unsigned)(i))
#define MTSU_PORT_GRAY_JUMP(l)       (0x200u + 4u * (unsigned)(l))
#define MTSU_PORT_FAULT_CNT          0x240u
#define MTSU_PORT_BLK_ERR_CNT        0x244u
#define MTSU_PORT_FRAME_CNT          0x248u
#define MTSU_PORT_FRAME_ERR_CNT      0x24Cu
#define MTSU_PORT_DROP_CNT           0x250u
#define MTSU_PORT_CANCEL_CNT         0x254u
#define MTSU_PORT_TRUNC_CNT          0x258u
#define MTSU_PORT_RESYNC_CNT         0x25Cu
#define MTSU_PORT_PERR_CNT           0x260u
#define MTSU_PORT_STAMP_INV_CNT      0x264u

/* slot index of slot s on physical lane l */
#define MTSU_SLOT(l, s)              (5u * (unsigned)(l) + (unsigned)(s))

#define MTSU_PORT_CTRL_ENABLE        0x00000001u
#define MTSU_PORT_MAX_LEN_MASK       0x00003FFFu
#define MTSU_PORT_OFS_FRAC_BITS      16u

/* port status */
#define MTSU_PORT_STATUS_ALIGNED     0x00000001u
#define MTSU_PORT_STATUS_OFS_VALID   0x00000002u
#define MTSU_PORT_STATUS_ACQ_MASK    0x000000F0u
#define MTSU_PORT_STATUS_ACQ_SHIFT   4u
#define MTSU_PORT_STATUS_DEG_MASK    0x00000F00u
#define MTSU_PORT_STATUS_DEG_SHIFT   8u
#define MTSU_PORT_LOCK_MASK          0x000FFFFFu

/* lane number of slot s in SLOT_LANE_l, skew of lane 4j + m in SKEW_j */
#define MTSU_SLOT_LANE_SHIFT(s)      (5u * (unsigned)(s))
#define MTSU_SLOT_LANE_MASK(s)       (0x1Fu << MTSU_SLOT_LANE_SHIFT(s))
#define MTSU_SKEW_SHIFT(m)           (8u * (unsigned)(m))
#define MTSU_SKEW_MASK(m)            (0xFFu << MTSU_SKEW_SHIFT(m))
#define MTSU_HDR_ERR_MASK            0x0000FFFFu

#endif /* MTSU_REGS_H */
