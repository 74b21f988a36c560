# =============================================================================
# test.mk : substream multiplexer unit tests
# =============================================================================

MUX_TB_LIST := dv/unit/mux/sch_mux_tb.f

UNIT_TESTS += mux_random_1 mux_random_2 mux_random_3 mux_random_no10 mux_narrow mux_narrow_8bit \
  mux_long mux_tiny mux_reset mux_large mux_back_to_back mux_skew mux_overrun mux_small_queues \
  mux_rows mux_context mux_job_reset mux_chroma mux_chroma_short mux_zero_pace mux_random_start \
  mux_verilator mux_chroma_min_header mux_fill_reset

TEST_mux_random_1     = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,61,SCENARIO=0 FRAMES=16)
TEST_mux_random_2     = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,62,SCENARIO=0 FRAMES=16)
TEST_mux_random_3     = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,63,SCENARIO=0 FRAMES=16)
TEST_mux_random_no10  = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,64,SCENARIO=0 FRAMES=16 SCH_HAS_10BIT=0)
TEST_mux_narrow       = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,65,SCENARIO=1 FRAMES=4)
TEST_mux_narrow_8bit  = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,66,SCENARIO=7 FRAMES=2)
TEST_mux_long         = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,67,SCENARIO=2 FRAMES=8)
TEST_mux_tiny         = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,68,SCENARIO=3 FRAMES=16)
TEST_mux_reset        = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,69,SCENARIO=4 FRAMES=16)
TEST_mux_large        = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,70,SCENARIO=5 FRAMES=3)
TEST_mux_back_to_back = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,71,SCENARIO=6 FRAMES=24)
TEST_mux_skew         = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,72,SCENARIO=8 FRAMES=16)
TEST_mux_overrun      = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,73,SCENARIO=9 FRAMES=16)
TEST_mux_small_queues = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,76,SCENARIO=0 FRAMES=16 BALANCE_DEPTH=3 HEADER_DEPTH=3 SEGMENT_DEPTH=2 ZERO_DEPTH=2)
TEST_mux_rows         = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,77,SCENARIO=10 FRAMES=8)
TEST_mux_context      = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,78,SCENARIO=11 FRAMES=30)
TEST_mux_job_reset    = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,79,SCENARIO=12 FRAMES=40)
TEST_mux_chroma       = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,80,SCENARIO=13 FRAMES=4)
TEST_mux_chroma_short = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,81,SCENARIO=14 FRAMES=4)
TEST_mux_zero_pace    = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,82,SCENARIO=15 FRAMES=3)
TEST_mux_chroma_min_header = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,83,SCENARIO=16 FRAMES=4)
TEST_mux_fill_reset   = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,84,SCENARIO=17 FRAMES=8)
TEST_mux_random_start = $(call sim_cmd,$(MUX_TB_LIST),sch_mux_tb,74,SCENARIO=4 FRAMES=8,sch_mux)
TEST_mux_verilator    = $(call verilator_cmd,$(MUX_TB_LIST),sch_mux_tb,75,SCENARIO=0 FRAMES=8,mux)
