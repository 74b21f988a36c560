# =============================================================================
# test.mk : memory agent unit tests
# =============================================================================

FM_AGENT_TB_LIST := dv/unit/fm_agent/sch_fm_agent_tb.f

UNIT_TESTS += fm_agent_directed fm_agent_random_1 fm_agent_random_2 fm_agent_random_3 \
  fm_agent_directed_random_start fm_agent_random_start fm_agent_verilator

TEST_fm_agent_directed              = $(call sim_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,11,MODE=1)
TEST_fm_agent_random_1              = $(call sim_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,12,MODE=0)
TEST_fm_agent_random_2              = $(call sim_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,13,MODE=0)
TEST_fm_agent_random_3              = $(call sim_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,14,MODE=0 FRAMES=1500)
TEST_fm_agent_directed_random_start = $(call sim_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,15,MODE=1,sch_fm_agent)
TEST_fm_agent_random_start          = $(call sim_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,16,MODE=0,sch_fm_agent)
TEST_fm_agent_verilator             = $(call verilator_cmd,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,17,MODE=0,fm_agent)
