# =============================================================================
# test.mk : mode decision unit tests
# =============================================================================

DECIDE_TB_LIST := dv/unit/decide/sch_decide_tb.f

UNIT_TESTS += decide_all decide_all_s2 decide_two_modes decide_nobp decide_no10 \
  decide_all_random decide_two_modes_random decide_all_verilator

TEST_decide_all              = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,1,)
TEST_decide_all_s2           = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,2,BLOCKS=40000)
TEST_decide_two_modes        = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,3,CAND_PRESENT=5\'b11010)
TEST_decide_nobp             = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,4,SCH_HAS_BP=0)
TEST_decide_no10             = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,5,SCH_HAS_10BIT=0)
TEST_decide_all_random       = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,6,,sch_decide)
TEST_decide_two_modes_random = $(call sim_cmd,$(DECIDE_TB_LIST),sch_decide_tb,7,CAND_PRESENT=5\'b11010,sch_decide)
TEST_decide_all_verilator    = $(call verilator_cmd,$(DECIDE_TB_LIST),sch_decide_tb,8,,decide_all)

# Evaluators that answer late and out of step, and a coder that stalls,
# against the model
DECIDE_LATE_TB_LIST := dv/unit/decide/sch_decide_late_tb.f

UNIT_TESTS += decide_late decide_late_alternate decide_late_budget decide_late_two_modes \
  decide_late_random decide_late_verilator

TEST_decide_late           = $(call sim_cmd,$(DECIDE_LATE_TB_LIST),sch_decide_late_tb,61,SCENARIO=0 FRAMES=8)
TEST_decide_late_alternate = $(call sim_cmd,$(DECIDE_LATE_TB_LIST),sch_decide_late_tb,62,SCENARIO=2 FRAMES=8)
TEST_decide_late_budget    = $(call sim_cmd,$(DECIDE_LATE_TB_LIST),sch_decide_late_tb,63,SCENARIO=4 FRAMES=8)
TEST_decide_late_two_modes = $(call sim_cmd,$(DECIDE_LATE_TB_LIST),sch_decide_late_tb,65,SCENARIO=0 FRAMES=8 CAND_PRESENT=5\'b11010)
TEST_decide_late_random    = $(call sim_cmd,$(DECIDE_LATE_TB_LIST),sch_decide_late_tb,64,SCENARIO=0 FRAMES=6,sch_decide)
TEST_decide_late_verilator = $(call verilator_cmd,$(DECIDE_LATE_TB_LIST),sch_decide_late_tb,66,SCENARIO=0 FRAMES=3,decide_late)
