# =============================================================================
# test.mk : neighbourhood store unit tests
# =============================================================================

ENC_NBR_TB_LIST := dv/unit/enc_nbr/sch_enc_nbr_tb.f

UNIT_TESTS += enc_nbr_model_1 enc_nbr_model_2 enc_nbr_model_no10 enc_nbr_model_random_start \
  enc_nbr_random_1 enc_nbr_random_2 enc_nbr_no10 enc_nbr_nobp enc_nbr_random_start \
  enc_nbr_full_rate enc_nbr_full_rate_narrow enc_nbr_full_rate_w10 enc_nbr_full_rate_jitter \
  enc_nbr_full_rate_narrow_jitter enc_nbr_full_rate_nine enc_nbr_verilator

TEST_enc_nbr_model_1            = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,81,MODEL=1 BLOCKS=20000)
TEST_enc_nbr_model_2            = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,82,MODEL=1 BLOCKS=20000)
TEST_enc_nbr_model_no10         = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,83,MODEL=1 SCH_HAS_10BIT=0 BLOCKS=10000)
TEST_enc_nbr_model_random_start = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,84,MODEL=1 BLOCKS=10000,sch_enc_nbr)
TEST_enc_nbr_random_1           = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,71,BLOCKS=20000)
TEST_enc_nbr_random_2           = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,72,BLOCKS=20000)
TEST_enc_nbr_no10               = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,73,SCH_HAS_10BIT=0 BLOCKS=10000)
TEST_enc_nbr_nobp               = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,74,SCH_HAS_BP=0 BLOCKS=10000)
TEST_enc_nbr_random_start       = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,75,BLOCKS=10000,sch_enc_nbr)
TEST_enc_nbr_full_rate          = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,76,FULL_RATE=1 MODEL=1 RESETS=0 BLOCKS=4000,sch_enc_nbr)
TEST_enc_nbr_full_rate_narrow   = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,78,FULL_RATE=2 MODEL=1 RESETS=0 BLOCKS=4000)
TEST_enc_nbr_full_rate_w10      = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,79,FULL_RATE=3 MODEL=1 RESETS=0 BLOCKS=4000)
TEST_enc_nbr_full_rate_jitter   = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,86,FULL_RATE=1 JITTER=2 MODEL=1 RESETS=0 BLOCKS=4000)
TEST_enc_nbr_full_rate_narrow_jitter = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,87,FULL_RATE=2 JITTER=3 MODEL=1 RESETS=0 BLOCKS=4000)
TEST_enc_nbr_full_rate_nine     = $(call sim_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,88,FULL_RATE=4 MODEL=1 RESETS=0 BLOCKS=4000)
TEST_enc_nbr_verilator          = $(call verilator_cmd,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,77,MODEL=1 BLOCKS=6000,enc_nbr)
