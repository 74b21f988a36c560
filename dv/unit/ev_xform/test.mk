# =============================================================================
# test.mk : transform evaluator unit tests
# =============================================================================

EV_XFORM_TB_LIST    := dv/unit/ev_xform/sch_ev_xform_tb.f
EV_XFORM_MODEL_LIST := dv/unit/ev_xform/sch_ev_xform_model_tb.f
XFORM_PKG_TB_LIST   := dv/unit/ev_xform/sch_xform_pkg_tb.f

UNIT_TESTS += ev_xform_random_1 ev_xform_random_2 ev_xform_no10 ev_xform_random_start \
  ev_xform_verilator ev_xform_model ev_xform_model_no10 ev_xform_model_random_start \
  xform_pkg

TEST_ev_xform_random_1           = $(call sim_cmd,$(EV_XFORM_TB_LIST),sch_ev_xform_tb,71,BLOCKS=12000)
TEST_ev_xform_random_2           = $(call sim_cmd,$(EV_XFORM_TB_LIST),sch_ev_xform_tb,72,BLOCKS=12000)
TEST_ev_xform_no10               = $(call sim_cmd,$(EV_XFORM_TB_LIST),sch_ev_xform_tb,73,SCH_HAS_10BIT=0)
TEST_ev_xform_random_start       = $(call sim_cmd,$(EV_XFORM_TB_LIST),sch_ev_xform_tb,74,BLOCKS=4000,sch_ev_xform)
TEST_ev_xform_verilator          = $(call verilator_cmd,$(EV_XFORM_TB_LIST),sch_ev_xform_tb,75,BLOCKS=4000,ev_xform)
TEST_ev_xform_model              = $(call sim_cmd,$(EV_XFORM_MODEL_LIST),sch_ev_xform_tb,77,MODEL=1)
TEST_ev_xform_model_no10         = $(call sim_cmd,$(EV_XFORM_MODEL_LIST),sch_ev_xform_tb,78,MODEL=1 SCH_HAS_10BIT=0)
TEST_ev_xform_model_random_start = $(call sim_cmd,$(EV_XFORM_MODEL_LIST),sch_ev_xform_tb,79,MODEL=1,sch_ev_xform)
TEST_xform_pkg                   = $(call sim_cmd,$(XFORM_PKG_TB_LIST),sch_xform_pkg_tb,76,)
