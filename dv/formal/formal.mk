# =============================================================================
# formal.mk : formal proofs of the small units
# =============================================================================

SBY ?= sby

FORMAL_DIR   := dv/formal
FORMAL_BUILD  = $(BUILD)/formal

# Proofs as <sby file stem>.<task>
FORMAL_PROOFS := \
  sch_fifo.depth2 sch_fifo.depth3 sch_fifo.depth4 sch_fifo.depth5 sch_fifo.depth8 sch_fifo.depth32 \
  sch_fm_agent.rows sch_fm_agent.outstanding sch_fm_agent.pages sch_fm_agent.write_data \
  sch_fm_agent.read_data sch_fm_agent.addresses sch_fm_agent.zero_credit sch_mux_zero.depth2 \
  sch_mux_zero.depth4 sch_mux_zero.depth64

.PHONY: formal

# The longest proofs, which start first under make -j
FORMAL_LONG := sch_fm_agent.addresses

# Every proof must end in PASS. A failed or undecided proof, or one whose
# tool did not run, leaves another status or none, and fails the target.
formal: $(addprefix formal-,$(filter $(FORMAL_LONG),$(FORMAL_PROOFS)) \
  $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS)))
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  status=$$(cat $(FORMAL_BUILD)/$$proof/status 2>/dev/null | head -n 1 | cut -d' ' -f1); \
	  printf '%-28s %s\n' "$$proof" "$${status:-NONE}"; \
	  [ "$$status" = PASS ] || failed=1; \
	done; \
	[ $$failed = 0 ] && echo "PASS formal proofs" || { echo "FAIL formal proofs"; exit 1; }

# A proof runs in the folder of its sby file, whose file paths are relative
# to it. TMPDIR is kept short because abc can hang under a long one.
formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.log
	cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f $(word 1,$(subst ., ,$*)).sby \
	  -d $(abspath $(FORMAL_BUILD))/$* $(word 2,$(subst ., ,$*)) >$(abspath $(FORMAL_BUILD))/$*.log 2>&1 || \
	  { tail -n 20 $(abspath $(FORMAL_BUILD))/$*.log; exit 1; }
	@grep -q '^PASS' $(FORMAL_BUILD)/$*/status || { tail -n 20 $(abspath $(FORMAL_BUILD))/$*.log; exit 1; }

# =============================================================================
# The same properties in the simulator
# =============================================================================

# The unit testbenches run again with the new checkers bound, because their
# own file lists do not read the checker list.
FORMAL_FIFO_TB_LIST  := $(FORMAL_DIR)/sch_fifo_order_tb.f
FORMAL_AGENT_TB_LIST := $(FORMAL_DIR)/sch_fm_agent_order_tb.f

UNIT_TESTS += sva_fifo_d2 sva_fifo_d3 sva_fifo_d5 sva_fifo_d16_w40 sva_fifo_d5_random

TEST_sva_fifo_d2        = $(call sim_cmd,$(FORMAL_FIFO_TB_LIST),sch_fifo_tb,41,DEPTH=2)
TEST_sva_fifo_d3        = $(call sim_cmd,$(FORMAL_FIFO_TB_LIST),sch_fifo_tb,42,DEPTH=3)
TEST_sva_fifo_d5        = $(call sim_cmd,$(FORMAL_FIFO_TB_LIST),sch_fifo_tb,43,DEPTH=5)
TEST_sva_fifo_d16_w40   = $(call sim_cmd,$(FORMAL_FIFO_TB_LIST),sch_fifo_tb,44,DEPTH=16 WIDTH=40)
TEST_sva_fifo_d5_random = $(call sim_cmd,$(FORMAL_FIFO_TB_LIST),sch_fifo_tb,45,DEPTH=5,sch_fifo)

UNIT_TESTS += sva_fm_agent_directed sva_fm_agent_random_1 sva_fm_agent_random_2 \
  sva_fm_agent_random_start

TEST_sva_fm_agent_directed     = $(call sim_cmd,$(FORMAL_AGENT_TB_LIST),sch_fm_agent_tb,51,MODE=1)
TEST_sva_fm_agent_random_1     = $(call sim_cmd,$(FORMAL_AGENT_TB_LIST),sch_fm_agent_tb,52,MODE=0)
TEST_sva_fm_agent_random_2     = $(call sim_cmd,$(FORMAL_AGENT_TB_LIST),sch_fm_agent_tb,53,MODE=0)
TEST_sva_fm_agent_random_start = $(call sim_cmd,$(FORMAL_AGENT_TB_LIST),sch_fm_agent_tb,54,MODE=0,sch_fm_agent)

# Units whose FIFOs the order checker watches in their own benches
UNIT_TESTS += sva_mux_random_1 sva_mux_fill_reset sva_dec_parse_small sva_ingest_basic \
  sva_decide_all sva_dec_out_small sva_loop_mixed

TEST_sva_mux_random_1    = $(call sim_cmd,$(FORMAL_DIR)/sch_mux_order_tb.f,sch_mux_tb,71,SCENARIO=0 FRAMES=16)
TEST_sva_mux_fill_reset  = $(call sim_cmd,$(FORMAL_DIR)/sch_mux_order_tb.f,sch_mux_tb,85,SCENARIO=17 FRAMES=8)
TEST_sva_dec_parse_small = $(call sim_cmd,$(FORMAL_DIR)/sch_dec_parse_order_tb.f,sch_dec_parse_tb,72,$(DEC_PARSE_SMALL))
TEST_sva_ingest_basic    = $(call sim_cmd,$(FORMAL_DIR)/sch_ingest_order_tb.f,sch_ingest_tb,73,SCENARIO=0)
TEST_sva_decide_all      = $(call sim_cmd,$(FORMAL_DIR)/sch_decide_order_tb.f,sch_decide_tb,74,)
TEST_sva_dec_out_small   = $(call sim_cmd,$(FORMAL_DIR)/sch_dec_out_order_tb.f,sch_dec_out_tb,75,FRAME_W=64 FRAME_H=8)
TEST_sva_loop_mixed      = $(call sim_cmd,$(FORMAL_DIR)/sch_loop_order_tb.f,sch_loop_tb,76,SCENARIO=0 FRAMES=16)
