# =============================================================================
# test.mk : parser tests with the rate-control proof's assumptions checked
# =============================================================================

DEC_PARSE_RATE_ENV_TB_LIST := dv/unit/dec_parse_rate/sch_dec_parse_rate_env_tb.f

UNIT_TESTS += rate_env_tall rate_env_deep rate_env_sliver_reset rate_env_wide_reset \
  rate_env_random_start

TEST_rate_env_tall          = $(call sim_cmd,$(DEC_PARSE_RATE_ENV_TB_LIST),sch_dec_parse_tb,81,$(DEC_PARSE_TALL) RATE_COVER=1)
TEST_rate_env_deep          = $(call sim_cmd,$(DEC_PARSE_RATE_ENV_TB_LIST),sch_dec_parse_tb,82,$(DEC_PARSE_DEEP) RATE_COVER=1)
TEST_rate_env_sliver_reset  = $(call sim_cmd,$(DEC_PARSE_RATE_ENV_TB_LIST),sch_dec_parse_tb,83,$(DEC_PARSE_SLIVER) RATE_COVER=1 MID_RESET=1)
TEST_rate_env_wide_reset    = $(call sim_cmd,$(DEC_PARSE_RATE_ENV_TB_LIST),sch_dec_parse_tb,84,$(DEC_PARSE_WIDE) MODEL=1 MID_RESET=1)
TEST_rate_env_random_start  = $(call sim_cmd,$(DEC_PARSE_RATE_ENV_TB_LIST),sch_dec_parse_tb,85,$(DEC_PARSE_COLUMN) RATE_COVER=1,sch_dec_parse)
