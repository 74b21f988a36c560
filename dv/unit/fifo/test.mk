# =============================================================================
# test.mk : FIFO unit tests
# =============================================================================

FIFO_TB_LIST := dv/unit/fifo/sch_fifo_tb.f

UNIT_TESTS += fifo_d2 fifo_d3 fifo_d5 fifo_d16_w40 fifo_d2_random fifo_d5_random fifo_d5_verilator

TEST_fifo_d2           = $(call sim_cmd,$(FIFO_TB_LIST),sch_fifo_tb,1,DEPTH=2)
TEST_fifo_d3           = $(call sim_cmd,$(FIFO_TB_LIST),sch_fifo_tb,2,DEPTH=3)
TEST_fifo_d5           = $(call sim_cmd,$(FIFO_TB_LIST),sch_fifo_tb,3,DEPTH=5)
TEST_fifo_d16_w40      = $(call sim_cmd,$(FIFO_TB_LIST),sch_fifo_tb,4,DEPTH=16 WIDTH=40)
TEST_fifo_d2_random    = $(call sim_cmd,$(FIFO_TB_LIST),sch_fifo_tb,5,DEPTH=2,sch_fifo)
TEST_fifo_d5_random    = $(call sim_cmd,$(FIFO_TB_LIST),sch_fifo_tb,6,DEPTH=5,sch_fifo)
TEST_fifo_d5_verilator = $(call verilator_cmd,$(FIFO_TB_LIST),sch_fifo_tb,7,DEPTH=5,fifo_d5)
