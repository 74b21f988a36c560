# =============================================================================
# test.mk : agent write path unit test
# =============================================================================

FM_AGENT_WR_TB_LIST := dv/unit/fm_agent_wr/sch_fm_agent_wr_tb.f

UNIT_TESTS += fm_agent_wr_frame_end

TEST_fm_agent_wr_frame_end = $(call sim_cmd,$(FM_AGENT_WR_TB_LIST),sch_fm_agent_wr_tb,93,FRAMES=400)
