# =============================================================================
# test.mk : decoder raster output tests
# =============================================================================

DEC_OUT_TB_LIST := dv/unit/dec_out/sch_dec_out_tb.f

UNIT_TESTS += dec_out_small dec_out_8bit dec_out_wide_rate dec_out_wide_random dec_out_reset \
  dec_out_no10 dec_out_random_start dec_out_verilator dec_out_full_rate dec_out_narrow_rate \
  dec_out_one_column_rate dec_out_two_column_rate

TEST_dec_out_small           = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,1,FRAME_W=64 FRAME_H=8)
TEST_dec_out_8bit            = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,2,FRAME_W=136 FRAME_H=10 DEPTH10=0)
TEST_dec_out_wide_rate       = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,3,FRAME_W=1920 FRAME_H=8 THROUGHPUT=1 FRAMES=2)
TEST_dec_out_wide_random     = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,4,FRAME_W=1920 FRAME_H=6 FRAMES=2)
TEST_dec_out_reset           = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,5,FRAME_W=72 FRAME_H=12 MID_RESET=1)
TEST_dec_out_no10            = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,6,FRAME_W=64 FRAME_H=4 SCH_HAS_10BIT=0)
TEST_dec_out_random_start    = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,7,FRAME_W=72 FRAME_H=12,sch_dec_out)
TEST_dec_out_verilator       = $(call verilator_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,8,FRAME_W=200 FRAME_H=6 MID_RESET=1,dec_out)
TEST_dec_out_full_rate       = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,9,FRAME_W=1920 FRAME_H=1080 THROUGHPUT=1 FRAMES=1)
TEST_dec_out_narrow_rate     = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,10,FRAME_W=64 FRAME_H=16 THROUGHPUT=1)
TEST_dec_out_one_column_rate = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,11,FRAME_W=8 FRAME_H=8 THROUGHPUT=1)
TEST_dec_out_two_column_rate = $(call sim_cmd,$(DEC_OUT_TB_LIST),sch_dec_out_tb,12,FRAME_W=16 FRAME_H=12 THROUGHPUT=1)
