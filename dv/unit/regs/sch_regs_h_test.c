/* =============================================================================
 * sch_regs_h_test.c : software register header against the datasheet
 * ============================================================================= */

#include <stdio.h>

#include "sch_regs.h"

static int checks;
static int failures;

static void check(int ok, const char *what) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL sch_regs_h_test: %s\n", what);
  }
}

static unsigned field(unsigned width, unsigned shift) {
  return (width == 32u ? 0xFFFFFFFFu : ((1u << width) - 1u)) << shift;
}

int main(void) {
  unsigned entry;
  unsigned all = 0u;
  const unsigned irq[13] = {
      SCH_IRQ_ENC_DONE,     SCH_IRQ_DEC_DONE,      SCH_IRQ_IN_DROP,        SCH_IRQ_LINE_SHORT,
      SCH_IRQ_LINE_LONG,    SCH_IRQ_SOF_EARLY,     SCH_IRQ_CFG_REFUSED,    SCH_IRQ_PARTIAL_REFUSED,
      SCH_IRQ_AXI_WR_ERR,   SCH_IRQ_AXI_RD_ERR,    SCH_IRQ_PARSE_OVERRUN,  SCH_IRQ_DEC_WAIT,
      SCH_IRQ_BP_UNSUPPORTED};

  /* offsets */
  check(SCH_REG_ID == 0x000u && SCH_REG_BUILD == 0x004u && SCH_REG_CTRL == 0x008u, "offsets 0-8");
  check(SCH_REG_STATUS == 0x00Cu && SCH_REG_FRAME_SIZE == 0x010u, "offsets C-10");
  check(SCH_REG_SLICE_SIZE == 0x014u && SCH_REG_FORMAT == 0x018u, "offsets 14-18");
  check(SCH_REG_FM_BASE == 0x01Cu && SCH_REG_WIN_COL == 0x020u, "offsets 1C-20");
  check(SCH_REG_WIN_ROW == 0x024u && SCH_REG_IRQ_STATUS == 0x028u, "offsets 24-28");
  check(SCH_REG_IRQ_ENABLE == 0x02Cu && SCH_REG_ENC_FRAMES == 0x030u, "offsets 2C-30");
  check(SCH_REG_DEC_FRAMES == 0x034u && SCH_REG_AXI_ERRORS == 0x038u, "offsets 34-38");
  check(SCH_REG_QP_TABLE(0) == 0x040u && SCH_REG_QP_TABLE(15) == 0x07Cu, "QP table offsets");
  check(SCH_REG_LAMBDA(0) == 0x080u && SCH_REG_LAMBDA(19) == 0x0CCu, "lambda offsets");
  check(SCH_QP_TABLE_ENTRIES == 16u && SCH_LAMBDA_ENTRIES == 20u, "table sizes");

  /* field positions */
  check(SCH_BUILD_HAS_10BIT_MASK == field(1u, SCH_BUILD_HAS_10BIT_SHIFT), "BUILD.HAS_10BIT");
  check(SCH_BUILD_HAS_BP_MASK == field(1u, SCH_BUILD_HAS_BP_SHIFT), "BUILD.HAS_BP");
  check(SCH_BUILD_SPR_LIMIT_MASK == field(8u, 8u), "BUILD slices per row limit");
  check(SCH_BUILD_VERSION_MASK == field(16u, 16u), "BUILD.VERSION");
  check(SCH_CTRL_ENC_EN_MASK == field(1u, 0u) && SCH_CTRL_DEC_EN_MASK == field(1u, 1u), "CTRL");
  check(SCH_CTRL_PARTIAL_MASK == field(1u, 2u) && SCH_CTRL_COMMIT_MASK == field(1u, 3u), "CTRL");
  check(SCH_STATUS_ENC_BUSY_MASK == field(1u, 0u) && SCH_STATUS_DEC_BUSY_MASK == field(1u, 1u),
        "STATUS busy bits");
  check(SCH_STATUS_CFG_OK_MASK == field(1u, 2u) && SCH_STATUS_FMT_HOLD_MASK == field(1u, 3u),
        "STATUS CFG_OK and FMT_HOLD");
  check(SCH_FRAME_SIZE_FRAME_W_MASK == field(12u, SCH_FRAME_SIZE_FRAME_W_SHIFT), "FRAME_W");
  check(SCH_FRAME_SIZE_FRAME_H_MASK == field(12u, SCH_FRAME_SIZE_FRAME_H_SHIFT), "FRAME_H");
  check(SCH_SLICE_SIZE_SLICE_W_MASK == field(12u, SCH_SLICE_SIZE_SLICE_W_SHIFT), "SLICE_W");
  check(SCH_SLICE_SIZE_SLICE_H_MASK == field(12u, SCH_SLICE_SIZE_SLICE_H_SHIFT), "SLICE_H");
  check(SCH_FORMAT_DEPTH10_MASK == field(1u, SCH_FORMAT_DEPTH10_SHIFT), "DEPTH10");
  check(SCH_FORMAT_BPP_MASK == field(4u, SCH_FORMAT_BPP_SHIFT), "BPP");
  check(SCH_FORMAT_QP_INIT_MASK == field(5u, SCH_FORMAT_QP_INIT_SHIFT), "QP_INIT");
  check(SCH_FM_BASE_BASE_MASK == field(28u, SCH_FM_BASE_BASE_SHIFT), "FM_BASE");
  check(SCH_WIN_COL_FIRST_MASK == field(5u, SCH_WIN_COL_FIRST_SHIFT), "WIN_COL first");
  check(SCH_WIN_COL_LAST_MASK == field(5u, SCH_WIN_COL_LAST_SHIFT), "WIN_COL last");
  check(SCH_WIN_ROW_FIRST_MASK == field(11u, SCH_WIN_ROW_FIRST_SHIFT), "WIN_ROW first");
  check(SCH_WIN_ROW_LAST_MASK == field(11u, SCH_WIN_ROW_LAST_SHIFT), "WIN_ROW last");
  check(SCH_AXI_ERRORS_WR_MASK == field(16u, SCH_AXI_ERRORS_WR_SHIFT), "AXI_ERRORS write");
  check(SCH_AXI_ERRORS_RD_MASK == field(16u, SCH_AXI_ERRORS_RD_SHIFT), "AXI_ERRORS read");
  check(SCH_QP_TABLE_TH_MASK == field(16u, SCH_QP_TABLE_TH_SHIFT), "QP_TABLE.TH");
  check(SCH_QP_TABLE_QP_MASK == field(5u, SCH_QP_TABLE_QP_SHIFT), "QP_TABLE.QP");
  check(SCH_LAMBDA_VALUE_MASK == field(24u, SCH_LAMBDA_VALUE_SHIFT), "LAMBDA");

  /* interrupt bits 0 to 12 in table order */
  for (entry = 0u; entry < 13u; entry++) {
    check(irq[entry] == 1u << entry, "interrupt bit position");
    all |= irq[entry];
  }
  check(all == SCH_IRQ_ALL, "interrupt mask");

  /* reset values: 1920 by 1080, 480 by 108 slices, 8-bit at 8 bpp, QP_INIT 4 */
  check(SCH_ID_VALUE == 0x53434642u, "ID");
  check(SCH_BUILD_VALUE(1, 1) == 0x01001E03u && SCH_BUILD_VALUE(0, 1) == 0x01001E02u, "BUILD");
  check(SCH_FRAME_SIZE_RESET == ((1920u << SCH_FRAME_SIZE_FRAME_W_SHIFT) |
                                 (1080u << SCH_FRAME_SIZE_FRAME_H_SHIFT)),
        "FRAME_SIZE reset");
  check(SCH_SLICE_SIZE_RESET == ((480u << SCH_SLICE_SIZE_SLICE_W_SHIFT) |
                                 (108u << SCH_SLICE_SIZE_SLICE_H_SHIFT)),
        "SLICE_SIZE reset");
  check(SCH_FORMAT_RESET == ((8u << SCH_FORMAT_BPP_SHIFT) | (4u << SCH_FORMAT_QP_INIT_SHIFT)),
        "FORMAT reset");
  check(SCH_STATUS_RESET == SCH_STATUS_CFG_OK_MASK, "STATUS reset");
  check(SCH_CTRL_RESET == 0u && SCH_FM_BASE_RESET == 0u && SCH_WIN_COL_RESET == 0u &&
            SCH_WIN_ROW_RESET == 0u && SCH_IRQ_STATUS_RESET == 0u && SCH_IRQ_ENABLE_RESET == 0u,
        "zero resets");
  check(SCH_ENC_FRAMES_RESET == 0u && SCH_DEC_FRAMES_RESET == 0u && SCH_AXI_ERRORS_RESET == 0u,
        "counter resets");
  for (entry = 0u; entry < SCH_QP_TABLE_ENTRIES; entry++) {
    long threshold = 1200L * (long)entry - 12000L;
    unsigned th = (unsigned)(threshold & 0xFFFFL);
    unsigned qp = entry < 3u ? 0u : entry - 3u;
    check(SCH_QP_TABLE_RESET(entry) == ((qp << 16) | th), "QP table reset");
  }
  check(SCH_QP_TABLE_RESET(0) == 0x0000D120u, "TH_0 is -12000");
  check(SCH_QP_TABLE_RESET(15) == 0x000C1770u, "TH_15 is 6000 with QP 12");
  for (entry = 0u; entry < SCH_LAMBDA_ENTRIES; entry++) {
    unsigned long lambda = 5ul;
    unsigned step;
    for (step = 0u; step < entry; step++) {
      lambda *= 2ul;
    }
    check(SCH_LAMBDA_RESET(entry) == lambda, "lambda reset");
    check((SCH_LAMBDA_RESET(entry) & ~SCH_LAMBDA_VALUE_MASK) == 0u, "lambda reset fits");
  }

  if (failures == 0) {
    printf("PASS sch_regs_h_test: %d checks\n", checks);
    return 0;
  }
  printf("FAIL sch_regs_h_test: %d of %d checks\n", failures, checks);
  return 1;
}
