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
DEC_PARSE_SPARSE        := FRAME_W=1920 FRAME_H=128 SLICE_W=64 SLICE_H=64 BPP=10 DEPTH10=1 QP_INIT=5
DEC_PARSE_SPARSE_SINGLE := FRAME_W=1920 FRAME_H=128 SLICE_W=1920 SLICE_H=64 BPP=8 QP_INIT=4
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
TEST_dec_parse_rc_sliver       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,24,$(DEC_PARSE_SLIVER) RATE_COVER=1)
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

# =============================================================================
# Paced read data and dense frame starts
# =============================================================================

# $(call dec_parse_runs,VARIABLES) runs the command of every variable named,
# all of them even after a failure, and fails if any failed
dec_parse_runs = status=0; $(foreach run,$(1),$($(run)) || status=1;) exit $$status

# Short runs of read data with long pauses, so that eight reads stay open and
# the agent holds back the parser's commands
DEC_PARSE_PACED_384 := FRAME_W=384 FRAME_H=36 SLICE_W=224 SLICE_H=12 BPP=10 DEPTH10=1 QP_INIT=6 \
  LATENCY=20 PACE_ON=2 PACE_OFF=23
DEC_PARSE_PACED_312 := FRAME_W=312 FRAME_H=10 SLICE_W=304 SLICE_H=10 BPP=10 DEPTH10=1 QP_INIT=9 \
  LATENCY=20 PACE_ON=4 PACE_OFF=29

DEC_PARSE_PACED_FRAMES_1 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,90,$(DEC_PARSE_PACED_384) FRAMES=12 MODEL=1 REQUIRE_FULL=1)
DEC_PARSE_PACED_FRAMES_2 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,94,$(DEC_PARSE_PACED_384) FRAMES=12 MODEL=1 REQUIRE_FULL=1)
DEC_PARSE_PACED_FRAMES_3 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,91,$(DEC_PARSE_PACED_384) FRAMES=8)
DEC_PARSE_PACED_FRAMES_4 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,92,$(DEC_PARSE_PACED_312) FRAMES=12 MODEL=1)
DEC_PARSE_PACED_FRAMES_5 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,93,$(DEC_PARSE_PACED_312) FRAMES=12 MODEL=1)
DEC_PARSE_PACED_FRAMES_6 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,89,$(DEC_PARSE_PACED_312) FRAMES=8)

# Frames of 1 to 3 slice rows of 2 to 4 slices, drawn at random once, with
# slices of 160 to 400 pixels and 150 beats or more at 8 or 10 bpp, QP_INIT
# over its range, 10 to 40 clocks of latency and runs of 1 to 4 clocks with
# valid and 15 to 35 without. On the model's tiles such slices leave reads of
# their ends open when their last block parses, which smaller slices do not.
DEC_PARSE_PACED_RANDOM_1 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,95,FRAME_W=496 FRAME_H=10 SLICE_W=304 SLICE_H=10 BPP=8 QP_INIT=6 LATENCY=34 PACE_ON=3 PACE_OFF=33 FRAMES=12 MODEL=1)
DEC_PARSE_PACED_RANDOM_2 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,96,FRAME_W=640 FRAME_H=30 SLICE_W=232 SLICE_H=10 BPP=10 DEPTH10=1 QP_INIT=2 LATENCY=32 PACE_ON=4 PACE_OFF=20 FRAMES=12 MODEL=1)
DEC_PARSE_PACED_RANDOM_3 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,97,FRAME_W=416 FRAME_H=30 SLICE_W=240 SLICE_H=10 BPP=8 QP_INIT=3 LATENCY=23 PACE_ON=1 PACE_OFF=18 FRAMES=12 MODEL=1)
DEC_PARSE_PACED_RANDOM_4 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,98,FRAME_W=376 FRAME_H=30 SLICE_W=224 SLICE_H=10 BPP=10 DEPTH10=1 QP_INIT=10 LATENCY=38 PACE_ON=1 PACE_OFF=26 FRAMES=12 MODEL=1)
DEC_PARSE_PACED_RANDOM_5 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,99,FRAME_W=696 FRAME_H=30 SLICE_W=232 SLICE_H=10 BPP=10 DEPTH10=1 QP_INIT=6 LATENCY=13 PACE_ON=3 PACE_OFF=19 FRAMES=12 MODEL=1)
DEC_PARSE_PACED_RANDOM_6 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,100,FRAME_W=1560 FRAME_H=8 SLICE_W=392 SLICE_H=8 BPP=8 QP_INIT=5 LATENCY=11 PACE_ON=4 PACE_OFF=16 FRAMES=12 MODEL=1)

# Frames whose first block rows cost nearly the cost cap, on the model's
# wave, with read data 40 clocks after the address at one beat a clock
DEC_PARSE_DENSE := MODEL=1 WAVE=1 THROUGHPUT=1 STEADY=1 STALL_FREE=1 FRAMES=1

DEC_PARSE_DENSE_START_1 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,101,FRAME_W=632 FRAME_H=286 SLICE_W=104 SLICE_H=22 BPP=8 QP_INIT=1 WAVE_X=1585 WAVE_Y=2728 WAVE_SHIFT=66 $(DEC_PARSE_DENSE))
DEC_PARSE_DENSE_START_2 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,102,FRAME_W=1656 FRAME_H=52 SLICE_W=104 SLICE_H=26 BPP=10 DEPTH10=1 QP_INIT=2 WAVE_X=1765 WAVE_Y=2528 WAVE_SHIFT=124 $(DEC_PARSE_DENSE))
DEC_PARSE_DENSE_START_3 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,103,FRAME_W=936 FRAME_H=26 SLICE_W=80 SLICE_H=26 BPP=10 DEPTH10=1 QP_INIT=1 WAVE_X=2438 WAVE_Y=2598 WAVE_SHIFT=185 $(DEC_PARSE_DENSE))
DEC_PARSE_DENSE_START_4 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,104,FRAME_W=384 FRAME_H=66 SLICE_W=72 SLICE_H=22 BPP=10 DEPTH10=1 QP_INIT=0 WAVE_X=2351 WAVE_Y=2029 WAVE_SHIFT=9 $(DEC_PARSE_DENSE))
DEC_PARSE_DENSE_START_5 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,105,FRAME_W=480 FRAME_H=72 SLICE_W=136 SLICE_H=24 BPP=10 DEPTH10=1 QP_INIT=1 WAVE_X=975 WAVE_Y=2628 WAVE_SHIFT=199 $(DEC_PARSE_DENSE))

UNIT_TESTS += dec_parse_paced_frames dec_parse_paced_random dec_parse_dense_start

TEST_dec_parse_paced_frames = $(call dec_parse_runs,$(addprefix DEC_PARSE_PACED_FRAMES_,1 2 3 4 5 6))
TEST_dec_parse_paced_random = $(call dec_parse_runs,$(addprefix DEC_PARSE_PACED_RANDOM_,1 2 3 4 5 6))
TEST_dec_parse_dense_start = $(call dec_parse_runs,$(addprefix DEC_PARSE_DENSE_START_,1 2 3 4 5))
