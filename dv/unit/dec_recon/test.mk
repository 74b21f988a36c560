# =============================================================================
# test.mk : reconstruction unit tests against the reference model
# =============================================================================

DEC_RECON_TB_LIST ?= dv/unit/dec_recon/sch_dec_recon_tb.f
DEC_RECON_SAMPLE_LIST ?= dv/unit/dec_recon/sch_dec_recon_sample_tb.f

DEC_RECON_SMALL  := FRAME_W=128 FRAME_H=16 SLICE_W=64 SLICE_H=8 BPP=8 QP_INIT=4
DEC_RECON_NARROW := FRAME_W=200 FRAME_H=12 SLICE_W=64 SLICE_H=6 BPP=6 QP_INIT=2
DEC_RECON_WIDE   := FRAME_W=1920 FRAME_H=8 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=3
DEC_RECON_WIDE8  := FRAME_W=1920 FRAME_H=12 SLICE_W=64 SLICE_H=6 BPP=8 QP_INIT=1
DEC_RECON_SPR17  := FRAME_W=1088 FRAME_H=8 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=6
DEC_RECON_SINGLE := FRAME_W=256 FRAME_H=16 SLICE_W=256 SLICE_H=4 BPP=8 QP_INIT=2
DEC_RECON_TALL   := FRAME_W=136 FRAME_H=24 SLICE_W=128 SLICE_H=12 BPP=8 QP_INIT=3
DEC_RECON_LONE   := FRAME_W=64 FRAME_H=24 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=2
DEC_RECON_PAIR   := FRAME_W=72 FRAME_H=24 SLICE_W=64 SLICE_H=4 BPP=10 DEPTH10=1 QP_INIT=2
DEC_RECON_QP8    := FRAME_W=136 FRAME_H=12 SLICE_W=72 SLICE_H=6 BPP=8 QP_SWEEP=1 FRAMES=16
DEC_RECON_QP10   := FRAME_W=200 FRAME_H=8 SLICE_W=96 SLICE_H=4 BPP=10 DEPTH10=1 QP_SWEEP=1 FRAMES=20
DEC_RECON_DEEP   := FRAME_W=1920 FRAME_H=32 SLICE_W=64 SLICE_H=16 BPP=10 DEPTH10=1 QP_INIT=2

UNIT_TESTS += dec_recon_small dec_recon_narrow dec_recon_wide dec_recon_wide8 dec_recon_spr17 \
  dec_recon_single dec_recon_tall dec_recon_lone dec_recon_qp8 dec_recon_qp10 \
  dec_recon_extremes dec_recon_flat dec_recon_noise dec_recon_corrupt dec_recon_corrupt_wide \
  dec_recon_nobp dec_recon_no10 dec_recon_reset dec_recon_random_start dec_recon_random_above \
  dec_recon_random_wave dec_recon_rate_dpcm \
  dec_recon_rate_mixed dec_recon_rate_lone dec_recon_rate_pair dec_recon_verilator dec_recon_sample \
  dec_recon_wide_levels

TEST_dec_recon_small        = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,201,$(DEC_RECON_SMALL) FRAMES=6 REQUIRE_MODES=31)
TEST_dec_recon_narrow       = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,202,$(DEC_RECON_NARROW) FRAMES=6)
TEST_dec_recon_wide         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,203,$(DEC_RECON_WIDE) REQUIRE_MODES=31 FRAMES=6)
TEST_dec_recon_wide8        = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,204,$(DEC_RECON_WIDE8) REQUIRE_MODES=31)
TEST_dec_recon_spr17        = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,205,$(DEC_RECON_SPR17) REQUIRE_MODES=31)
TEST_dec_recon_single       = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,206,$(DEC_RECON_SINGLE) FRAMES=5 REQUIRE_MODES=31)
TEST_dec_recon_tall         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,207,$(DEC_RECON_TALL) FRAMES=5 REQUIRE_MODES=31)
TEST_dec_recon_lone         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,208,$(DEC_RECON_LONE) FRAMES=5 REQUIRE_MODES=31)
TEST_dec_recon_qp8          = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,209,$(DEC_RECON_QP8) REQUIRE_MODES=31)
TEST_dec_recon_qp10         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,210,$(DEC_RECON_QP10) REQUIRE_MODES=31)
TEST_dec_recon_extremes     = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,211,$(DEC_RECON_SPR17) CONTENT=3 FRAMES=4)
TEST_dec_recon_flat         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,212,$(DEC_RECON_NARROW) CONTENT=4 FRAMES=4)
TEST_dec_recon_noise        = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,213,$(DEC_RECON_SMALL) CONTENT=2 FRAMES=3)
TEST_dec_recon_corrupt      = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,214,$(DEC_RECON_NARROW) CORRUPT=1 FRAMES=8 REQUIRE_MODES=31)
TEST_dec_recon_corrupt_wide = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,215,$(DEC_RECON_WIDE) CORRUPT=1 FRAMES=3 REQUIRE_MODES=31)
TEST_dec_recon_nobp         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,216,$(DEC_RECON_SMALL) CORRUPT=1 FRAMES=8 SCH_HAS_BP=0 REQUIRE_MODES=31)
TEST_dec_recon_no10         = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,217,$(DEC_RECON_TALL) SCH_HAS_10BIT=0)
TEST_dec_recon_reset        = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,218,$(DEC_RECON_SMALL) MID_RESET=1 FRAMES=3)
TEST_dec_recon_random_start = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,219,$(DEC_RECON_NARROW),sch_dec_recon)
TEST_dec_recon_random_above = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,225,$(DEC_RECON_SMALL) MID_RESET=1,sch_dec_recon_above)
TEST_dec_recon_random_wave  = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,226,$(DEC_RECON_SMALL) MID_RESET=1,sch_dec_recon_wave)
TEST_dec_recon_rate_dpcm    = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,220,$(DEC_RECON_WIDE) THROUGHPUT=1 MASK=2 CONTENT=1 REQUIRE_DPCM=1 FRAMES=2)
TEST_dec_recon_rate_mixed   = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,221,$(DEC_RECON_WIDE) THROUGHPUT=1 FRAMES=3)
TEST_dec_recon_rate_lone    = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,222,$(DEC_RECON_LONE) THROUGHPUT=1 MASK=2 CONTENT=1 FRAMES=3)
TEST_dec_recon_rate_pair    = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,224,$(DEC_RECON_PAIR) THROUGHPUT=1 MASK=2 CONTENT=1 FRAMES=3)
TEST_dec_recon_verilator    = $(call verilator_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,223,$(DEC_RECON_NARROW) MID_RESET=1,dec_recon)
TEST_dec_recon_sample       = $(call sim_cmd,$(DEC_RECON_SAMPLE_LIST),sch_dec_recon_sample_tb,227,)
TEST_dec_recon_wide_levels  = $(call sim_cmd,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,228,$(DEC_RECON_DEEP) CORRUPT=1 FRAMES=2 REQUIRE_WIDE=100)
