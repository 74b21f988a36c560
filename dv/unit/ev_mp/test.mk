# =============================================================================
# test.mk : midpoint and two-color evaluator unit tests
# =============================================================================

EV_MP_TB_LIST := dv/unit/ev_mp/sch_ev_mp_tb.f

UNIT_TESTS += ev_mp_random_1 ev_mp_random_2 ev_mp_no10 ev_mp_random_start ev_mp_verilator

TEST_ev_mp_random_1     = $(call sim_cmd,$(EV_MP_TB_LIST),sch_ev_mp_tb,61,BLOCKS=20000)
TEST_ev_mp_random_2     = $(call sim_cmd,$(EV_MP_TB_LIST),sch_ev_mp_tb,62,BLOCKS=20000)
TEST_ev_mp_no10         = $(call sim_cmd,$(EV_MP_TB_LIST),sch_ev_mp_tb,63,SCH_HAS_10BIT=0)
TEST_ev_mp_random_start = $(call sim_cmd,$(EV_MP_TB_LIST),sch_ev_mp_tb,64,BLOCKS=6000,sch_ev_mp)
TEST_ev_mp_verilator    = $(call verilator_cmd,$(EV_MP_TB_LIST),sch_ev_mp_tb,65,BLOCKS=6000,ev_mp)
