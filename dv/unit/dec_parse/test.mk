# =============================================================================
# test.mk : decoder parser, reconstruction and output tests
# =============================================================================

DEC_PARSE_TB_LIST := dv/unit/dec_parse/sch_dec_parse_tb.f

DEC_PARSE_SMALL  := FRAME_W=128 FRAME_H=16 SLICE_W=64 SLICE_H=8 BPP=8 QP_INIT=4
DEC_PARSE_NARROW := FRAME_W=200 FRAME_H=12 SLICE_W=64 SLICE_H=6 BPP=6 QP_INIT=0
DEC_PARSE_WIDE   := FRAME_W=1920 FRAME_H=8 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=2
DEC_PARSE_SPR17  := FRAME_W=1088 FRAME_H=8 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=7
DEC_PARSE_SINGLE := FRAME_W=256 FRAME_H=8 SLICE_W=256 SLICE_H=2 BPP=8 QP_INIT=1
DEC_PARSE_TALL   := FRAME_W=136 FRAME_H=24 SLICE_W=128 SLICE_H=12 BPP=8 QP_INIT=3
DEC_PARSE_DEEP   := FRAME_W=1920 FRAME_H=32 SLICE_W=64 SLICE_H=16 BPP=10 DEPTH10=1 QP_INIT=5
DEC_PARSE_LONG   := FRAME_W=1920 FRAME_H=32 SLICE_W=1920 SLICE_H=16 BPP=8 QP_INIT=4
# Slices of more lines than their window holds past the coded part, so that
# the fetch leaves a slice's tail unread
DEC_PARSE_SPARSE        := FRAME_W=1920 FRAME_H=64 SLICE_W=64 SLICE_H=32 BPP=10 DEPTH10=1 QP_INIT=5
DEC_PARSE_SPARSE_SINGLE := FRAME_W=1920 FRAME_H=64 SLICE_W=1920 SLICE_H=32 BPP=8 QP_INIT=4
DEC_PARSE_SLIVER := FRAME_W=264 FRAME_H=48 SLICE_W=64 SLICE_H=24 BPP=6 QP_INIT=2
DEC_PARSE_COLUMN := FRAME_W=64 FRAME_H=64 SLICE_W=64 SLICE_H=16 BPP=10 DEPTH10=1 QP_INIT=0
DEC_PARSE_EDGE   := FRAME_W=200 FRAME_H=32 SLICE_W=64 SLICE_H=16 BPP=8 QP_INIT=2
DEC_PARSE_PAIR   := FRAME_W=72 FRAME_H=64 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=2
DEC_PARSE_WAVE   := FRAME_W=72 FRAME_H=240 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=4
DEC_PARSE_TRIPLE := FRAME_W=248 FRAME_H=480 SLICE_W=120 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=6
DEC_PARSE_QUAD   := FRAME_W=200 FRAME_H=600 SLICE_W=64 SLICE_H=6 BPP=10 DEPTH10=1 QP_INIT=6

UNIT_TESTS += dec_parse_small dec_parse_narrow dec_parse_wide_rate dec_parse_wide_random \
  dec_parse_spr17 dec_parse_single dec_parse_single_rate dec_parse_tall dec_parse_corrupt \
  dec_parse_corrupt_wide dec_parse_reset dec_parse_nobp dec_parse_no10 dec_parse_random_start \
  dec_parse_sparse dec_parse_sparse_single dec_parse_deep_rate dec_parse_verilator \
  dec_parse_rc_small dec_parse_rc_narrow dec_parse_rc_wide dec_parse_rc_sliver \
  dec_parse_rc_long dec_parse_rc_reset dec_parse_rc_random_start dec_parse_rc_corrupt \
  dec_parse_dpcm_rate dec_parse_dpcm_column_rate dec_parse_pair_rate dec_parse_sliver_rate dec_parse_wave_rate dec_parse_reset_wide \
  dec_parse_triple_rate dec_parse_quad_rate dec_parse_row_end_hold \
  dec_parse_model_small dec_parse_model_narrow dec_parse_model_wide dec_parse_model_sliver \
  dec_parse_model_column dec_parse_model_reset dec_parse_model_random_start dec_parse_model_nobp \
  dec_parse_model_corrupt dec_parse_model_corrupt_narrow

TEST_dec_parse_small        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,1,$(DEC_PARSE_SMALL))
TEST_dec_parse_narrow       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,2,$(DEC_PARSE_NARROW))
TEST_dec_parse_wide_rate    = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,3,$(DEC_PARSE_WIDE) THROUGHPUT=1)
TEST_dec_parse_wide_random  = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,4,$(DEC_PARSE_WIDE) TWO_ROWS=1)
TEST_dec_parse_spr17        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,5,$(DEC_PARSE_SPR17))
TEST_dec_parse_single       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,6,$(DEC_PARSE_SINGLE))
TEST_dec_parse_single_rate  = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,7,$(DEC_PARSE_SINGLE) THROUGHPUT=1)
TEST_dec_parse_tall         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,8,$(DEC_PARSE_TALL))
TEST_dec_parse_corrupt      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,9,$(DEC_PARSE_NARROW) CORRUPT=1)
TEST_dec_parse_corrupt_wide = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,10,$(DEC_PARSE_WIDE) CORRUPT=1 REQUIRE_WIDE=40)
TEST_dec_parse_reset        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,11,$(DEC_PARSE_NARROW) MID_RESET=1)
TEST_dec_parse_nobp         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,12,$(DEC_PARSE_SMALL) SCH_HAS_BP=0)
TEST_dec_parse_no10         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,13,$(DEC_PARSE_SMALL) SCH_HAS_10BIT=0)
TEST_dec_parse_random_start = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,14,$(DEC_PARSE_NARROW),sch_dec_parse)
TEST_dec_parse_sparse        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,16,$(DEC_PARSE_SPARSE) SPARSE=1)
TEST_dec_parse_sparse_single = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,17,$(DEC_PARSE_SPARSE_SINGLE) SPARSE=1)
TEST_dec_parse_deep_rate     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,18,$(DEC_PARSE_DEEP) THROUGHPUT=1 FRAMES=1)
TEST_dec_parse_verilator    = $(call verilator_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,15,$(DEC_PARSE_NARROW) MID_RESET=1,dec_parse)
TEST_dec_parse_rc_small        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,21,$(DEC_PARSE_TALL) RATE_COVER=1)
TEST_dec_parse_rc_narrow       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,22,$(DEC_PARSE_NARROW) RATE_COVER=1)
TEST_dec_parse_rc_wide         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,23,$(DEC_PARSE_DEEP) RATE_COVER=1)
TEST_dec_parse_rc_sliver       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,24,$(DEC_PARSE_SLIVER) RATE_COVER=1 TWO_ROWS=1)
TEST_dec_parse_rc_long         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,26,$(DEC_PARSE_LONG) RATE_COVER=1)
TEST_dec_parse_rc_reset        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,27,$(DEC_PARSE_SLIVER) RATE_COVER=1 MID_RESET=1)
TEST_dec_parse_rc_random_start = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,28,$(DEC_PARSE_COLUMN) RATE_COVER=1,sch_dec_parse)
TEST_dec_parse_rc_corrupt      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,29,$(DEC_PARSE_DEEP) CORRUPT=1)
TEST_dec_parse_dpcm_rate       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,30,$(DEC_PARSE_DEEP) THROUGHPUT=1 ALL_DPCM=1)
TEST_dec_parse_dpcm_column_rate = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,31,$(DEC_PARSE_COLUMN) THROUGHPUT=1 ALL_DPCM=1)
TEST_dec_parse_pair_rate       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,32,$(DEC_PARSE_PAIR) THROUGHPUT=1)
TEST_dec_parse_sliver_rate     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,33,$(DEC_PARSE_SLIVER) THROUGHPUT=1 FRAMES=1)
TEST_dec_parse_wave_rate       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,34,$(DEC_PARSE_WAVE) THROUGHPUT=1 FRAMES=1 MODEL=1 WAVE=1 STALL_FREE=1)
TEST_dec_parse_triple_rate     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,35,$(DEC_PARSE_TRIPLE) THROUGHPUT=1 FRAMES=1 MODEL=1 WAVE=1 STALL_FREE=1)
TEST_dec_parse_quad_rate       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,36,$(DEC_PARSE_QUAD) THROUGHPUT=1 FRAMES=1 MODEL=1 WAVE=1 STALL_FREE=1)
TEST_dec_parse_row_end_hold    = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,37,$(DEC_PARSE_NARROW) ROW_END_HOLD=1)
TEST_dec_parse_model_small        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,41,$(DEC_PARSE_TALL) MODEL=1)
TEST_dec_parse_model_narrow       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,42,$(DEC_PARSE_EDGE) MODEL=1)
TEST_dec_parse_model_wide         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,43,$(DEC_PARSE_DEEP) MODEL=1)
TEST_dec_parse_model_sliver       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,44,$(DEC_PARSE_SLIVER) MODEL=1)
TEST_dec_parse_model_column       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,45,$(DEC_PARSE_COLUMN) MODEL=1 THROUGHPUT=1)
TEST_dec_parse_reset_wide         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,19,$(DEC_PARSE_WIDE) MODEL=1 MID_RESET=1,sch_dec_parse)
TEST_dec_parse_model_reset        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,46,$(DEC_PARSE_SPR17) MODEL=1 MID_RESET=1)
TEST_dec_parse_model_random_start = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,47,$(DEC_PARSE_SMALL) MODEL=1,sch_dec_parse)
TEST_dec_parse_model_nobp         = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,48,$(DEC_PARSE_SMALL) MODEL=1 SCH_HAS_BP=0)
TEST_dec_parse_model_corrupt        = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,49,$(DEC_PARSE_DEEP) MODEL=1 CORRUPT=1)
TEST_dec_parse_model_corrupt_narrow = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,50,$(DEC_PARSE_SLIVER) MODEL=1 CORRUPT=1)
