# =============================================================================
# test.mk : block-prediction evaluator unit tests
# =============================================================================

EV_BP_TB_LIST := dv/unit/ev_bp/sch_ev_bp_tb.f

UNIT_TESTS += ev_bp_random_1 ev_bp_random_2 ev_bp_model ev_bp_no10 ev_bp_random_start \
  ev_bp_verilator

TEST_ev_bp_random_1     = $(call sim_cmd,$(EV_BP_TB_LIST),sch_ev_bp_tb,71,BLOCKS=8000)
TEST_ev_bp_random_2     = $(call sim_cmd,$(EV_BP_TB_LIST),sch_ev_bp_tb,72,BLOCKS=8000)
TEST_ev_bp_model        = $(call sim_cmd,$(EV_BP_TB_LIST),sch_ev_bp_tb,76,BLOCKS=1000 MODEL_BLOCKS=30000)
TEST_ev_bp_no10         = $(call sim_cmd,$(EV_BP_TB_LIST),sch_ev_bp_tb,73,SCH_HAS_10BIT=0)
TEST_ev_bp_random_start = $(call sim_cmd,$(EV_BP_TB_LIST),sch_ev_bp_tb,74,BLOCKS=4000,sch_ev_bp)
TEST_ev_bp_verilator    = $(call verilator_cmd,$(EV_BP_TB_LIST),sch_ev_bp_tb,75,BLOCKS=4000,ev_bp)
