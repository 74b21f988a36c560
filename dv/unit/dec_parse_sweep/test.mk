# =============================================================================
# test.mk : parser rate sweep over narrow last slices
# =============================================================================

SWEEP_RATE := THROUGHPUT=1 STEADY=1 FRAMES=1
SWEEP_GAPS := LATENCY=120 DATA_GAP=10
SWEEP_WAVE_200 := WAVE_X=250 WAVE_Y=280 WAVE_SHIFT=110
SWEEP_WAVE_248 := WAVE_X=350 WAVE_Y=70 WAVE_SHIFT=14

# Slices per row, blocks in the last slice and rate
SWEEP_SPR2_W1_10  := FRAME_W=72 FRAME_H=96 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=0
SWEEP_SPR2_W7_8   := FRAME_W=120 FRAME_H=96 SLICE_W=64 SLICE_H=6 BPP=8 QP_INIT=0
SWEEP_SPR3_W2_6   := FRAME_W=192 FRAME_H=64 SLICE_W=88 SLICE_H=4 BPP=6 QP_INIT=0
SWEEP_SPR3_W1_10  := FRAME_W=248 FRAME_H=48 SLICE_W=120 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=6
SWEEP_SPR4_W3_8   := FRAME_W=240 FRAME_H=48 SLICE_W=72 SLICE_H=4 BPP=8 QP_INIT=5
SWEEP_SPR4_W6_10  := FRAME_W=240 FRAME_H=48 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=0
SWEEP_SPR4_W1_10  := FRAME_W=200 FRAME_H=120 SLICE_W=64 SLICE_H=6 BPP=10 DEPTH10=1 QP_INIT=6
SWEEP_SPR5_W4_6   := FRAME_W=288 FRAME_H=36 SLICE_W=64 SLICE_H=6 BPP=6 QP_INIT=0
SWEEP_SPR5_W1_8   := FRAME_W=584 FRAME_H=16 SLICE_W=144 SLICE_H=2 BPP=8 QP_INIT=0
SWEEP_SPR8_W5_10  := FRAME_W=488 FRAME_H=24 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=6
SWEEP_SPR8_W2_8   := FRAME_W=1136 FRAME_H=8 SLICE_W=160 SLICE_H=2 BPP=8 QP_INIT=0
SWEEP_SPR17_W6_6  := FRAME_W=1072 FRAME_H=12 SLICE_W=64 SLICE_H=6 BPP=6 QP_INIT=0
SWEEP_SPR17_W3_10 := FRAME_W=1560 FRAME_H=8 SLICE_W=96 SLICE_H=2 BPP=10 DEPTH10=1 QP_INIT=0
SWEEP_SPR30_W7_10 := FRAME_W=1912 FRAME_H=8 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=0
SWEEP_SPR24_W4_8  := FRAME_W=1504 FRAME_H=12 SLICE_W=64 SLICE_H=6 BPP=8 QP_INIT=0
SWEEP_SPR30_W1_6  := FRAME_W=1864 FRAME_H=12 SLICE_W=64 SLICE_H=6 BPP=6 QP_INIT=5
SWEEP_SPR3_W1_10F := FRAME_W=136 FRAME_H=96 SLICE_W=64 SLICE_H=6 BPP=10 DEPTH10=1 QP_INIT=6

UNIT_TESTS += sweep_spr2_w1_10 sweep_spr2_w7_8 sweep_spr3_w2_6 sweep_wave_248 \
  sweep_spr4_w3_8 sweep_spr4_w6_10 sweep_spr5_w4_6 sweep_spr5_w1_8 sweep_spr8_w5_10 \
  sweep_spr8_w2_8 sweep_spr17_w6_6 sweep_spr17_w3_10 sweep_spr30_w7_10 sweep_spr24_w4_8 \
  sweep_spr30_w1_6 sweep_gap_spr2_w1_10 sweep_gap_spr5_w4_6 sweep_gap_spr8_w2_8 \
  sweep_wave_200 sweep_fresh_10

TEST_sweep_spr2_w1_10     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,60,$(SWEEP_SPR2_W1_10) $(SWEEP_RATE) HEAVY=1)
TEST_sweep_spr2_w7_8      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,61,$(SWEEP_SPR2_W7_8) $(SWEEP_RATE) MODEL=1 EDGES=1)
TEST_sweep_spr3_w2_6      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,62,$(SWEEP_SPR3_W2_6) $(SWEEP_RATE) HEAVY=1)
TEST_sweep_wave_248       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,63,$(SWEEP_SPR3_W1_10) $(SWEEP_RATE) MODEL=1 WAVE=1 $(SWEEP_WAVE_248))
TEST_sweep_spr4_w3_8      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,64,$(SWEEP_SPR4_W3_8) $(SWEEP_RATE) HEAVY=1 REQUIRE_DRAW=16)
TEST_sweep_spr4_w6_10     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,65,$(SWEEP_SPR4_W6_10) $(SWEEP_RATE) MODEL=1 WAVE=1 $(SWEEP_WAVE_200))
TEST_sweep_spr5_w4_6      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,66,$(SWEEP_SPR5_W4_6) $(SWEEP_RATE) HEAVY=1)
TEST_sweep_spr5_w1_8      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,67,$(SWEEP_SPR5_W1_8) $(SWEEP_RATE) MODEL=1 EDGES=1)
TEST_sweep_spr8_w5_10     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,68,$(SWEEP_SPR8_W5_10) $(SWEEP_RATE) HEAVY=1 REQUIRE_DRAW=19)
TEST_sweep_spr8_w2_8      = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,69,$(SWEEP_SPR8_W2_8) $(SWEEP_RATE) HEAVY=1)
TEST_sweep_spr17_w6_6     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,70,$(SWEEP_SPR17_W6_6) $(SWEEP_RATE) MODEL=1 EDGES=1)
TEST_sweep_spr17_w3_10    = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,71,$(SWEEP_SPR17_W3_10) $(SWEEP_RATE) HEAVY=1)
TEST_sweep_spr30_w7_10    = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,72,$(SWEEP_SPR30_W7_10) $(SWEEP_RATE) HEAVY=1)
TEST_sweep_spr24_w4_8     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,73,$(SWEEP_SPR24_W4_8) $(SWEEP_RATE) MODEL=1 EDGES=1)
TEST_sweep_spr30_w1_6     = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,74,$(SWEEP_SPR30_W1_6) $(SWEEP_RATE) HEAVY=1 REQUIRE_DRAW=16)
TEST_sweep_gap_spr2_w1_10 = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,75,$(SWEEP_SPR2_W1_10) $(SWEEP_RATE) $(SWEEP_GAPS) MODEL=1 EDGES=1)
TEST_sweep_gap_spr5_w4_6  = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,76,$(SWEEP_SPR5_W4_6) $(SWEEP_RATE) $(SWEEP_GAPS) MODEL=1 EDGES=1)
TEST_sweep_gap_spr8_w2_8  = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,77,$(SWEEP_SPR8_W2_8) $(SWEEP_RATE) $(SWEEP_GAPS) HEAVY=1)
TEST_sweep_wave_200       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,78,$(SWEEP_SPR4_W1_10) $(SWEEP_RATE) MODEL=1 WAVE=1 $(SWEEP_WAVE_200))
TEST_sweep_fresh_10       = $(call sim_cmd,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,79,$(SWEEP_SPR3_W1_10F) $(SWEEP_RATE) HEAVY=1 REQUIRE_DRAW=19)
