/* =============================================================================
 * sch_regs.h : Schorl-FBC register offsets, fields and reset values
 * ============================================================================= */

#ifndef SCH_REGS_H
#define SCH_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */
#define SCH_REG_ID               0x000u
#define SCH_REG_BUILD            0x004u
#define SCH_REG_CTRL             0x008u
#define SCH_REG_STATUS           0x00Cu
#define SCH_REG_FRAME_SIZE       0x010u
#define SCH_REG_SLICE_SIZE       0x014u
#define SCH_REG_FORMAT           0x018u
#define SCH_REG_FM_BASE          0x01Cu
#define SCH_REG_WIN_COL          0x020u
#define SCH_REG_WIN_ROW          0x024u
#define SCH_REG_IRQ_STATUS       0x028u
#define SCH_REG_IRQ_ENABLE       0x02Cu
#define SCH_REG_ENC_FRAMES       0x030u
#define SCH_REG_DEC_FRAMES       0x034u
#define SCH_REG_AXI_ERRORS       0x038u
#define SCH_REG_QP_TABLE(i)      (0x040u + 4u * (unsigned)(i))
#define SCH_REG_LAMBDA(q)        (0x080u + 4u * (unsigned)(q))

#define SCH_QP_TABLE_ENTRIES     16u
#define SCH_LAMBDA_ENTRIES       20u

/* -----------------------------------------------------------------------------
 * ID and BUILD (RO)
 * -------------------------------------------------------------------------- */
#define SCH_ID_VALUE             0x53434642u

#define SCH_BUILD_HAS_10BIT_SHIFT 0u
#define SCH_BUILD_HAS_10BIT_MASK  0x00000001u
#define SCH_BUILD_HAS_BP_SHIFT    1u
#define SCH_BUILD_HAS_BP_MASK     0x00000002u
#define SCH_BUILD_SPR_LIMIT_SHIFT 8u
#define SCH_BUILD_SPR_LIMIT_MASK  0x0000FF00u
#define SCH_BUILD_VERSION_SHIFT   16u
#define SCH_BUILD_VERSION_MASK    0xFFFF0000u

#define SCH_BUILD_SPR_LIMIT       30u
/* Release 1.0: major version in the upper byte, minor in the lower */
#define SCH_BUILD_VERSION         0x0100u

/* BUILD as read from a build with the given features (each 0 or 1) */
#define SCH_BUILD_VALUE(has_10bit, has_bp)                                   \
  ((SCH_BUILD_VERSION << SCH_BUILD_VERSION_SHIFT) |                          \
   (SCH_BUILD_SPR_LIMIT << SCH_BUILD_SPR_LIMIT_SHIFT) |                      \
   (((unsigned)(has_bp) & 1u) << SCH_BUILD_HAS_BP_SHIFT) |                   \
   (((unsigned)(has_10bit) & 1u) << SCH_BUILD_HAS_10BIT_SHIFT))

/* -----------------------------------------------------------------------------
 * CTRL (RW, COMMIT is W1P and reads zero)
 * -------------------------------------------------------------------------- */
#define SCH_CTRL_ENC_EN_SHIFT    0u
#define SCH_CTRL_ENC_EN_MASK     0x00000001u
#define SCH_CTRL_DEC_EN_SHIFT    1u
#define SCH_CTRL_DEC_EN_MASK     0x00000002u
#define SCH_CTRL_PARTIAL_SHIFT   2u
#define SCH_CTRL_PARTIAL_MASK    0x00000004u
#define SCH_CTRL_COMMIT_SHIFT    3u
#define SCH_CTRL_COMMIT_MASK     0x00000008u

/* -----------------------------------------------------------------------------
 * STATUS (RO)
 * -------------------------------------------------------------------------- */
#define SCH_STATUS_ENC_BUSY_SHIFT 0u
#define SCH_STATUS_ENC_BUSY_MASK  0x00000001u
#define SCH_STATUS_DEC_BUSY_SHIFT 1u
#define SCH_STATUS_DEC_BUSY_MASK  0x00000002u
#define SCH_STATUS_CFG_OK_SHIFT   2u
#define SCH_STATUS_CFG_OK_MASK    0x00000004u
#define SCH_STATUS_FMT_HOLD_SHIFT 3u
#define SCH_STATUS_FMT_HOLD_MASK  0x00000008u

/* -----------------------------------------------------------------------------
 * FRAME_SIZE and SLICE_SIZE (RW)
 * -------------------------------------------------------------------------- */
#define SCH_FRAME_SIZE_FRAME_W_SHIFT 0u
#define SCH_FRAME_SIZE_FRAME_W_MASK  0x00000FFFu
#define SCH_FRAME_SIZE_FRAME_H_SHIFT 16u
#define SCH_FRAME_SIZE_FRAME_H_MASK  0x0FFF0000u

#define SCH_SLICE_SIZE_SLICE_W_SHIFT 0u
#define SCH_SLICE_SIZE_SLICE_W_MASK  0x00000FFFu
#define SCH_SLICE_SIZE_SLICE_H_SHIFT 16u
#define SCH_SLICE_SIZE_SLICE_H_MASK  0x0FFF0000u

/* -----------------------------------------------------------------------------
 * FORMAT (RW)
 * -------------------------------------------------------------------------- */
#define SCH_FORMAT_DEPTH10_SHIFT 0u
#define SCH_FORMAT_DEPTH10_MASK  0x00000001u
#define SCH_FORMAT_BPP_SHIFT     4u
#define SCH_FORMAT_BPP_MASK      0x000000F0u
#define SCH_FORMAT_QP_INIT_SHIFT 8u
#define SCH_FORMAT_QP_INIT_MASK  0x00001F00u

/* -----------------------------------------------------------------------------
 * FM_BASE (RW, bits 3:0 read zero)
 * -------------------------------------------------------------------------- */
#define SCH_FM_BASE_BASE_SHIFT   4u
#define SCH_FM_BASE_BASE_MASK    0xFFFFFFF0u

/* -----------------------------------------------------------------------------
 * WIN_COL and WIN_ROW (RW), first and last slice, inclusive
 * -------------------------------------------------------------------------- */
#define SCH_WIN_COL_FIRST_SHIFT  0u
#define SCH_WIN_COL_FIRST_MASK   0x0000001Fu
#define SCH_WIN_COL_LAST_SHIFT   16u
#define SCH_WIN_COL_LAST_MASK    0x001F0000u

#define SCH_WIN_ROW_FIRST_SHIFT  0u
#define SCH_WIN_ROW_FIRST_MASK   0x000007FFu
#define SCH_WIN_ROW_LAST_SHIFT   16u
#define SCH_WIN_ROW_LAST_MASK    0x07FF0000u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS (W1C) and IRQ_ENABLE (RW), one bit per event
 * -------------------------------------------------------------------------- */
#define SCH_IRQ_ENC_DONE         0x00000001u
#define SCH_IRQ_DEC_DONE         0x00000002u
#define SCH_IRQ_IN_DROP          0x00000004u
#define SCH_IRQ_LINE_SHORT       0x00000008u
#define SCH_IRQ_LINE_LONG        0x00000010u
#define SCH_IRQ_SOF_EARLY        0x00000020u
#define SCH_IRQ_CFG_REFUSED      0x00000040u
#define SCH_IRQ_PARTIAL_REFUSED  0x00000080u
#define SCH_IRQ_AXI_WR_ERR       0x00000100u
#define SCH_IRQ_AXI_RD_ERR       0x00000200u
#define SCH_IRQ_PARSE_OVERRUN    0x00000400u
#define SCH_IRQ_DEC_WAIT         0x00000800u
#define SCH_IRQ_BP_UNSUPPORTED   0x00001000u
#define SCH_IRQ_ALL              0x00001FFFu

/* -----------------------------------------------------------------------------
 * ENC_FRAMES and DEC_FRAMES (RO, wrap), AXI_ERRORS (WC, saturating)
 * -------------------------------------------------------------------------- */
#define SCH_AXI_ERRORS_WR_SHIFT  0u
#define SCH_AXI_ERRORS_WR_MASK   0x0000FFFFu
#define SCH_AXI_ERRORS_RD_SHIFT  16u
#define SCH_AXI_ERRORS_RD_MASK   0xFFFF0000u

/* -----------------------------------------------------------------------------
 * QP_TABLE[i] and LAMBDA[q] (RW)
 * -------------------------------------------------------------------------- */
#define SCH_QP_TABLE_TH_SHIFT    0u
#define SCH_QP_TABLE_TH_MASK     0x0000FFFFu
#define SCH_QP_TABLE_QP_SHIFT    16u
#define SCH_QP_TABLE_QP_MASK     0x001F0000u

#define SCH_LAMBDA_VALUE_SHIFT   0u
#define SCH_LAMBDA_VALUE_MASK    0x00FFFFFFu

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define SCH_CTRL_RESET           0x00000000u
#define SCH_STATUS_RESET         0x00000004u
#define SCH_FRAME_SIZE_RESET     0x04380780u
#define SCH_SLICE_SIZE_RESET     0x006C01E0u
#define SCH_FORMAT_RESET         0x00000480u
#define SCH_FM_BASE_RESET        0x00000000u
#define SCH_WIN_COL_RESET        0x00000000u
#define SCH_WIN_ROW_RESET        0x00000000u
#define SCH_IRQ_STATUS_RESET     0x00000000u
#define SCH_IRQ_ENABLE_RESET     0x00000000u
#define SCH_ENC_FRAMES_RESET     0x00000000u
#define SCH_DEC_FRAMES_RESET     0x00000000u
#define SCH_AXI_ERRORS_RESET     0x00000000u

/* TH_i = 1200 i - 12000 as 16-bit two's complement, QP_i = max(0, i - 3) */
#define SCH_QP_TABLE_RESET(i)                                                \
  (((((unsigned)(i) < 3u ? 0u : (unsigned)(i) - 3u) << SCH_QP_TABLE_QP_SHIFT) & \
    SCH_QP_TABLE_QP_MASK) |                                                  \
   ((1200u * (unsigned)(i) - 12000u) & SCH_QP_TABLE_TH_MASK))

/* lambda(q) = 5 * 2^q */
#define SCH_LAMBDA_RESET(q)      (5u << (unsigned)(q))

#endif /* SCH_REGS_H */
