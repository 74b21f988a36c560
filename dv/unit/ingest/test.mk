# =============================================================================
# test.mk : ingest unit tests
# =============================================================================

INGEST_TB_LIST := dv/unit/ingest/sch_ingest_tb.f

UNIT_TESTS += ingest_basic ingest_basic_no10 ingest_errors ingest_windows ingest_random_1 \
  ingest_random_2 ingest_random_3 ingest_random_no10 ingest_throughput ingest_random_start \
  ingest_verilator

TEST_ingest_basic        = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,41,SCENARIO=0)
TEST_ingest_basic_no10   = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,42,SCENARIO=0 SCH_HAS_10BIT=0)
TEST_ingest_errors       = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,43,SCENARIO=1)
TEST_ingest_windows      = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,44,SCENARIO=2 FRAMES=80)
TEST_ingest_random_1     = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,45,SCENARIO=3 FRAMES=120)
TEST_ingest_random_2     = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,46,SCENARIO=3 FRAMES=120)
TEST_ingest_random_3     = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,47,SCENARIO=3 FRAMES=120)
TEST_ingest_random_no10  = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,48,SCENARIO=3 SCH_HAS_10BIT=0)
TEST_ingest_throughput   = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,49,SCENARIO=4)
TEST_ingest_random_start = $(call sim_cmd,$(INGEST_TB_LIST),sch_ingest_tb,50,SCENARIO=3,sch_ingest)
TEST_ingest_verilator    = $(call verilator_cmd,$(INGEST_TB_LIST),sch_ingest_tb,51,SCENARIO=3,ingest)
