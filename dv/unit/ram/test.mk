# =============================================================================
# test.mk : RAM wrapper unit tests
# =============================================================================

RAM_TB_LIST := dv/unit/ram/sch_ram_sp_tb.f

UNIT_TESTS += ram_flop ram_flop_odd ram_m256x48 ram_m512x64 ram_tiled \
  ram_flop_odd_random ram_tiled_random ram_tiled_verilator

TEST_ram_flop            = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,1,WIDTH=8 DEPTH=16)
TEST_ram_flop_odd        = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,2,WIDTH=12 DEPTH=5)
TEST_ram_m256x48         = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,3,WIDTH=40 DEPTH=200)
TEST_ram_m512x64         = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,4,WIDTH=64 DEPTH=512)
TEST_ram_tiled           = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,5,WIDTH=100 DEPTH=1100)
TEST_ram_flop_odd_random = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,6,WIDTH=12 DEPTH=5,sch_ram_sp)
TEST_ram_tiled_random    = $(call sim_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,7,WIDTH=100 DEPTH=1100,sch_ram_sp)
TEST_ram_tiled_verilator = $(call verilator_cmd,$(RAM_TB_LIST),sch_ram_sp_tb,8,WIDTH=100 DEPTH=1100,ram_tiled)
