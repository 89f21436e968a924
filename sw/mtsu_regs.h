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
#define MTSU_IRQ_FCS                 0x20u
#define MTSU_IRQ_UNCORR              0x40u
#define MTSU_IRQ_FEC_ALIGN           0x80u
#define MTSU_IRQ_PORT_MASK           0xFFu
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
 * Reference capture and servo, global page
 * ========================================================================== */

#define MTSU_REF_IRQ_STATUS          0x018u
#define MTSU_REF_IRQ_MASK            0x01Cu

#define MTSU_SERVO_CTRL              0x200u
#define MTSU_SERVO_KP                0x204u
#define MTSU_SERVO_KI                0x208u
#define MTSU_SERVO_SLOPE_GAIN        0x20Cu
#define MTSU_SERVO_STEP_THRESH       0x210u
#define MTSU_SERVO_STEP_COUNT        0x214u
#define MTSU_SERVO_OUTLIER_THRESH    0x218u
#define MTSU_SERVO_OUTLIER_COUNT     0x21Cu
#define MTSU_SERVO_INTERVAL          0x220u
#define MTSU_SERVO_HOLDOVER          0x224u
#define MTSU_SERVO_STATUS            0x230u
#define MTSU_SERVO_OFS_LO            0x234u
#define MTSU_SERVO_OFS_HI            0x238u
#define MTSU_SERVO_FREQ_LO           0x23Cu
#define MTSU_SERVO_FREQ_HI           0x240u
#define MTSU_SERVO_ADJ_LO            0x244u
#define MTSU_SERVO_ADJ_HI            0x248u
#define MTSU_SERVO_UPDATE_CNT        0x250u
#define MTSU_SERVO_STEP_CNT          0x254u
#define MTSU_SERVO_OUTLIER_CNT       0x258u
#define MTSU_SERVO_HOLD_CNT          0x25Cu
#define MTSU_SERVO_STALE_CNT         0x260u

#define MTSU_REF_CTRL                0x300u
#define MTSU_PPS_WINDOW              0x304u
#define MTSU_PPS_MIN_WIDTH           0x308u
#define MTSU_PPS_GUARD               0x30Cu
#define MTSU_PPS_REANCHOR            0x310u
#define MTSU_REF_STATUS              0x314u
#define MTSU_PPS_OFS_LO              0x318u
#define MTSU_PPS_OFS_HI              0x31Cu
#define MTSU_PPS_TB_LO               0x320u
#define MTSU_PPS_TB_HI               0x324u
#define MTSU_MBX_CTRL                0x330u
#define MTSU_MBX_OFS_LO              0x334u
#define MTSU_MBX_OFS_HI              0x338u
#define MTSU_MBX_SEQ                 0x33Cu
#define MTSU_ACCEPT_CNT              0x340u
#define MTSU_MISSING_CNT             0x344u
#define MTSU_EARLY_CNT               0x348u
#define MTSU_GLITCH_CNT              0x34Cu
#define MTSU_REANCHOR_CNT            0x350u
#define MTSU_MBX_ACCEPT_CNT          0x354u
#define MTSU_MBX_REJECT_CNT          0x358u
#define MTSU_MBX_OVERWRITE_CNT       0x35Cu
#define MTSU_CAL_DONE_CNT            0x360u

/* reference and servo interrupt status and mask */
#define MTSU_REF_IRQ_ACCEPT          0x001u
#define MTSU_REF_IRQ_MISSING         0x002u
#define MTSU_REF_IRQ_EARLY           0x004u
#define MTSU_REF_IRQ_GLITCH          0x008u
#define MTSU_REF_IRQ_REANCHOR        0x010u
#define MTSU_REF_IRQ_MBX_ACCEPT      0x020u
#define MTSU_REF_IRQ_MBX_REJECT      0x040u
#define MTSU_REF_IRQ_CAL_DONE        0x080u
#define MTSU_REF_IRQ_SERVO_STEP      0x100u
#define MTSU_REF_IRQ_HOLD_ENTER      0x200u
#define MTSU_REF_IRQ_HOLD_LEAVE      0x400u
#define MTSU_REF_IRQ_MASK_ALL        0x7FFu

/* servo control and settings */
#define MTSU_SERVO_CTRL_EN           0x00000001u
#define MTSU_SERVO_CTRL_SRC_MBX      0x00000002u
#define MTSU_SERVO_COUNT_MASK        0x0000000Fu
#define MTSU_SERVO_COUNT_MIN         2u
#define MTSU_SERVO_COUNT_MAX         15u
#define MTSU_SERVO_GAIN_FRAC_BITS    40u

/* servo status */
#define MTSU_SERVO_STATE_MASK        0x00000003u
#define MTSU_SERVO_STATE_SHIFT       0u
#define MTSU_SERVO_STATE_OFF         0u
#define MTSU_SERVO_STATE_TRACK       1u
#define MTSU_SERVO_STATE_STEP_RUN    2u
#define MTSU_SERVO_STATE_HOLDOVER    3u
#define MTSU_SERVO_STEP_RUN_MASK     0x000000F0u
#define MTSU_SERVO_STEP_RUN_SHIFT    4u
#define MTSU_SERVO_OUTLIER_RUN_MASK  0x00000F00u
#define MTSU_SERVO_OUTLIER_RUN_SHIFT 8u
#define MTSU_SERVO_STEP_WAIT         0x00010000u

/* high words of the 48-bit offset, frequency and adjustment */
#define MTSU_SOFS_HI_MASK            0x0000FFFFu
#define MTSU_SOFS_FRAC_BITS          16u

/* reference control */
#define MTSU_REF_CTRL_PPS_EN         0x00000001u
#define MTSU_REF_CTRL_CAL_START      0x00000100u
#define MTSU_REF_CTRL_CAL_ABORT      0x00000200u
#define MTSU_REF_CTRL_CAL_LOG2_MASK  0x001F0000u
#define MTSU_REF_CTRL_CAL_LOG2_SHIFT 16u
#define MTSU_REF_CAL_LOG2_MIN        8u
#define MTSU_REF_CAL_LOG2_MAX        16u
#define MTSU_PPS_REANCHOR_MASK       0x0000000Fu

/* reference status */
#define MTSU_REF_STATUS_ANCHORED     0x00000001u
#define MTSU_REF_STATUS_CAL_BUSY     0x00000002u
#define MTSU_REF_STATUS_CAL_VALID    0x00000004u
#define MTSU_REF_STATUS_RUN_MASK     0x000000F0u
#define MTSU_REF_STATUS_RUN_SHIFT    4u
#define MTSU_REF_STATUS_CODE_MASK    0x0000FF00u
#define MTSU_REF_STATUS_CODE_SHIFT   8u

/* host mailbox */
#define MTSU_MBX_CTRL_EN             0x00000001u
#define MTSU_MBX_SEQ_MASK            0x0000FFFFu

/* ==========================================================================
 * Port page, offsets from MTSU_PORT_BASE(p)
 * ========================================================================== */

#define MTSU_PORT_CTRL               0x000u
#define MTSU_PORT_MAX_LEN            0x004u
#define MTSU_PORT_LATENCY            0x008u
#define MTSU_PORT_ASYM               0x00Cu
#define MTSU_PORT_FEC_CTRL           0x010u
#define MTSU_PORT_FEC_STATUS         0x014u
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
#define MTSU_PORT_FCS_ERR_CNT        0x268u
#define MTSU_PORT_FEC_CORR_CNT       0x270u
#define MTSU_PORT_FEC_UNCORR_CNT     0x274u
#define MTSU_PORT_FEC_SYM_CNT(x)     (0x280u + 4u * (unsigned)(x))

/* slot index of slot s on physical lane l */
#define MTSU_SLOT(l, s)              (5u * (unsigned)(l) + (unsigned)(s))

#define MTSU_PORT_CTRL_ENABLE        0x00000001u
#define MTSU_PORT_MAX_LEN_MASK       0x00003FFFu
#define MTSU_PORT_OFS_FRAC_BITS      16u

/* port status */
#define MTSU_PORT_FEC_CTRL_ENABLE    0x00000001u
#define MTSU_PORT_FEC_CTRL_BYP_CORR  0x00000002u
#define MTSU_PORT_FEC_CTRL_BYP_IND   0x00000004u

#define MTSU_PORT_FEC_STATUS_MODE    0x00000001u
#define MTSU_PORT_FEC_STATUS_LOCK_MASK  0x0000001Eu
#define MTSU_PORT_FEC_STATUS_LOCK_SHIFT 1u
#define MTSU_PORT_FEC_STATUS_LANE_SHIFT(l) (5u + 2u * (unsigned)(l))
#define MTSU_PORT_FEC_STATUS_LANE_MASK(l)  (0x3u << MTSU_PORT_FEC_STATUS_LANE_SHIFT(l))
#define MTSU_PORT_FEC_STATUS_ALIGNED 0x00002000u
#define MTSU_PORT_FEC_STATUS_INTERVAL_ROUNDED 0x00004000u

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
