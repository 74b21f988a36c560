# =============================================================================
# test.mk : DPCM loop and decision unit tests against the model
# =============================================================================

LOOP_TB_LIST := dv/unit/loop/sch_loop_tb.f
STEP_TB_LIST := dv/unit/loop/sch_dpcm_step_tb.f

UNIT_TESTS += loop_mixed loop_rate loop_alternate loop_noise loop_budget loop_nobp loop_no10 \
  loop_top_today loop_random_decide loop_random_dpcm loop_verilator dpcm_step dpcm_step_verilator

TEST_loop_mixed          = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,41,SCENARIO=0 FRAMES=16)
TEST_loop_rate           = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,42,SCENARIO=1 FRAMES=6)
TEST_loop_alternate      = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,43,SCENARIO=2 FRAMES=10)
TEST_loop_noise          = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,44,SCENARIO=3 FRAMES=6)
TEST_loop_budget         = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,45,SCENARIO=4 FRAMES=10)
TEST_loop_nobp           = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,46,SCENARIO=0 FRAMES=10 SCH_HAS_BP=0)
TEST_loop_no10           = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,47,SCENARIO=0 FRAMES=10 SCH_HAS_10BIT=0)
TEST_loop_top_today      = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,48,SCENARIO=0 FRAMES=10 CAND_PRESENT=5\'b11010)
TEST_loop_random_decide  = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,49,SCENARIO=0 FRAMES=10,sch_decide)
TEST_loop_random_dpcm    = $(call sim_cmd,$(LOOP_TB_LIST),sch_loop_tb,50,SCENARIO=2 FRAMES=10,sch_ev_dpcm)
TEST_loop_verilator      = $(call verilator_cmd,$(LOOP_TB_LIST),sch_loop_tb,51,SCENARIO=0 FRAMES=3,loop)
TEST_dpcm_step           = $(call sim_cmd,$(STEP_TB_LIST),sch_dpcm_step_tb,52,)
TEST_dpcm_step_verilator = $(call verilator_cmd,$(STEP_TB_LIST),sch_dpcm_step_tb,53,,dpcm_step)
