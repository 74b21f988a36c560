# =============================================================================
# test.mk : mux context store unit tests
# =============================================================================

MUX_CONTEXT_TB_LIST := dv/unit/mux_context/sch_mux_context_tb.f

UNIT_TESTS += mux_context_blocks mux_context_short

TEST_mux_context_blocks = $(call sim_cmd,$(MUX_CONTEXT_TB_LIST),sch_mux_context_tb,91,SHORT=0 FRAMES=300)
TEST_mux_context_short  = $(call sim_cmd,$(MUX_CONTEXT_TB_LIST),sch_mux_context_tb,92,SHORT=1 FRAMES=300)
