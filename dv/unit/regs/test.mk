# =============================================================================
# test.mk : register block unit tests
# =============================================================================

REGS_TB_LIST := dv/unit/regs/sch_regs_tb.f

UNIT_TESTS += regs_default regs_no10 regs_nobp regs_long regs_random_start regs_verilator

TEST_regs_default      = $(call sim_cmd,$(REGS_TB_LIST),sch_regs_tb,21,SCH_HAS_10BIT=1 SCH_HAS_BP=1)
TEST_regs_no10         = $(call sim_cmd,$(REGS_TB_LIST),sch_regs_tb,22,SCH_HAS_10BIT=0 SCH_HAS_BP=1)
TEST_regs_nobp         = $(call sim_cmd,$(REGS_TB_LIST),sch_regs_tb,23,SCH_HAS_10BIT=1 SCH_HAS_BP=0)
TEST_regs_long         = $(call sim_cmd,$(REGS_TB_LIST),sch_regs_tb,24,RANDOM_CYCLES=400000)
TEST_regs_random_start = $(call sim_cmd,$(REGS_TB_LIST),sch_regs_tb,25,SCH_HAS_10BIT=1,sch_regs)
TEST_regs_verilator    = $(call verilator_cmd,$(REGS_TB_LIST),sch_regs_tb,26,SCH_HAS_10BIT=1,regs)

UNIT_TESTS += regs_header

TEST_regs_header = mkdir -p $(BUILD)/regs_header && \
  $(CC) -std=c99 -Wall -Wextra -Werror -pedantic -Isw dv/unit/regs/sch_regs_h_test.c \
  -o $(BUILD)/regs_header/sch_regs_h_test && $(BUILD)/regs_header/sch_regs_h_test
