# =============================================================================
# test.mk : block coder unit tests
# =============================================================================

ENT_ENC_TB_LIST := dv/unit/ent_enc/sch_ent_enc_tb.f

UNIT_TESTS += ent_enc ent_enc_s2 ent_enc_no10 ent_enc_random ent_enc_no10_random \
  ent_enc_verilator

TEST_ent_enc              = $(call sim_cmd,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,1,)
TEST_ent_enc_s2           = $(call sim_cmd,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,2,BLOCKS=40000)
TEST_ent_enc_no10         = $(call sim_cmd,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,3,SCH_HAS_10BIT=0)
TEST_ent_enc_random       = $(call sim_cmd,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,4,,sch_ent_enc)
TEST_ent_enc_no10_random  = $(call sim_cmd,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,5,SCH_HAS_10BIT=0,sch_ent_enc)
TEST_ent_enc_verilator    = $(call verilator_cmd,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,6,,ent_enc)
