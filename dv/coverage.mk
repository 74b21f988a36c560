# =============================================================================
# coverage.mk : line, branch and cover-point coverage in Verilator
# =============================================================================

COVERAGE_DIR        = $(BUILD)/coverage
COVERAGE_JOBS      ?= $(shell nproc)
COVERAGE_TARGET    ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_PLAN       := doc/testplan.rst
COVERAGE_MODULE     := rtl/chk/sch_top_cover.sv
COVERAGE_REPORT     := dv/coverage/report.py
VERILATOR_COVERAGE  ?= verilator_coverage

# Toggle coverage stays off. Line coverage in Verilator also records the
# branch points of if and of the conditional operator, and user coverage
# records every cover property.
COVERAGE_FLAGS := --coverage-line --coverage-user

# The C++ is compiled without optimization, because every scenario is a build
# of its own and the compiler takes far longer than the runs. It halves the
# compile time and makes the runs several times slower.
COVERAGE_CXX := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: coverage coverage-data

# =============================================================================
# Builds and runs
# =============================================================================

COVERAGE_RUNS :=

# Each scenario's build and its first run form one job, so that make starts
# runs as their builds complete rather than after every build. A run fails
# the target unless it exits 0 with a PASS line and no FAIL line.
# $(call cov_build_cmd,BUILD_NAME,FILE_LIST,TOP,PARAMETERS)
cov_build_cmd = mkdir -p $(COVERAGE_DIR)/obj/$(1) && \
  $(VERILATOR) --binary --timing --assert $(COVERAGE_FLAGS) $(COVERAGE_CXX) --build-jobs 1 \
  -Wno-fatal -f $(2) --top $(3) $(addprefix -G,$(4)) -Mdir $(COVERAGE_DIR)/obj/$(1) \
  > $(COVERAGE_DIR)/obj/$(1).log 2>&1 || { tail -20 $(COVERAGE_DIR)/obj/$(1).log; exit 1; }

# $(call cov_run_cmd,RUN_NAME,BUILD_NAME,TOP,SEED[,PLUSARGS])
cov_run_cmd = mkdir -p $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs && \
  { $(COVERAGE_DIR)/obj/$(2)/V$(3) +seed=$(4) $(5) \
  +verilator+coverage+file+$(COVERAGE_DIR)/data/$(1).part \
  > $(COVERAGE_DIR)/logs/$(1).log 2>&1 || { echo "FAIL coverage run $(1)"; exit 1; }; } && \
  { grep -q '^PASS' $(COVERAGE_DIR)/logs/$(1).log && ! grep -q '^FAIL' $(COVERAGE_DIR)/logs/$(1).log \
  || { echo "FAIL coverage run $(1): no PASS line"; exit 1; }; } && \
  mv $(COVERAGE_DIR)/data/$(1).part $(COVERAGE_DIR)/data/$(1).dat

# $(call cov_job,BUILD_NAME,FILE_LIST,TOP,PARAMETERS,SEEDS,PREREQUISITE)
define cov_job
COVERAGE_RUNS += $(foreach seed,$(5),$(1).$(seed))
$$(COVERAGE_DIR)/data/$(1).$(firstword $(5)).dat: $(6)
	$$(call cov_build_cmd,$(1),$(2),$(3),$(4))
	$$(call cov_run_cmd,$(1).$(firstword $(5)),$(1),$(3),$(firstword $(5)))
$(foreach seed,$(wordlist 2,99,$(5)),$$(COVERAGE_DIR)/data/$(1).$(seed).dat: \
  $$(COVERAGE_DIR)/data/$(1).$(firstword $(5)).dat
	$$(call cov_run_cmd,$(1).$(seed),$(1),$(3),$(seed))
)
endef

# The testbench takes its scenario from +test=NAME, so one build of it per
# build of the design serves every scenario and seed.
# $(call cov_tb_build,BUILD)
define cov_tb_build
$$(COVERAGE_DIR)/obj/tb.$(1).done: $$(TB_MANIFEST)
	$$(call cov_build_cmd,tb.$(1),$$(TB_LIST),tb,$$(PARAMETERS_$(1)) IMAGES=\"$$(TB_IMAGES)\" MODES=$$(TB_MODES))
	touch $$@
endef

$(foreach build,default no10 nobp,$(eval $(call cov_tb_build,$(build))))

# $(call cov_tb,SCENARIO,BUILD,SEEDS)
define cov_tb
COVERAGE_RUNS += $(foreach seed,$(3),tb.$(2).$(1).$(seed))
$(foreach seed,$(3),$$(COVERAGE_DIR)/data/tb.$(2).$(1).$(seed).dat: $$(COVERAGE_DIR)/obj/tb.$(2).done
	$$(call cov_run_cmd,tb.$(2).$(1).$(seed),tb.$(2),tb,$(seed),+test=$(1))
)
endef

# $(call cov_unit,NAME,FILE_LIST,TOP,PARAMETERS,SEED)
cov_unit = $(call cov_job,unit.$(1),$(2),$(3),$(4),$(5))


# =============================================================================
# Top-level scenarios
# =============================================================================

$(eval $(call cov_tb,rate8,default,171 104))
$(eval $(call cov_tb,random,default,121 122 123))
$(eval $(call cov_tb,decode_full,default,118))
$(eval $(call cov_tb,framing,default,112))
$(eval $(call cov_tb,axi_errors,default,113))
$(eval $(call cov_tb,corrupt_any,default,139))
$(eval $(call cov_tb,bp_unsupported,nobp,143))
$(eval $(call cov_tb,no10,no10,132))
$(eval $(call cov_tb,slices,default,106))
$(eval $(call cov_tb,min_slice,default,108))
$(eval $(call cov_tb,wide_slice,default,130))
$(eval $(call cov_tb,gaps,default,114))
$(eval $(call cov_tb,reset,default,115))
$(eval $(call cov_tb,format_change,default,117))
$(eval $(call cov_tb,partial,default,116))
$(eval $(call cov_tb,dec_wait,default,133))
$(eval $(call cov_tb,dec_reset,default,136))
$(eval $(call cov_tb,throughput_72,default,155))

# =============================================================================
# Unit testbenches that run in Verilator
# =============================================================================

$(eval $(call cov_unit,dec_out,$(DEC_OUT_TB_LIST),sch_dec_out_tb,FRAME_W=200 FRAME_H=6 MID_RESET=1,8))
$(eval $(call cov_unit,dec_parse,$(DEC_PARSE_TB_LIST),sch_dec_parse_tb,$(DEC_PARSE_NARROW) MID_RESET=1,15))
$(eval $(call cov_unit,dec_recon,$(DEC_RECON_TB_LIST),sch_dec_recon_tb,$(DEC_RECON_NARROW) MID_RESET=1,223))
$(eval $(call cov_unit,decide_all,$(DECIDE_TB_LIST),sch_decide_tb,,8))
$(eval $(call cov_unit,enc_nbr,$(ENC_NBR_TB_LIST),sch_enc_nbr_tb,MODEL=1 BLOCKS=6000,77))
$(eval $(call cov_unit,ent_enc,$(ENT_ENC_TB_LIST),sch_ent_enc_tb,,6))
$(eval $(call cov_unit,ev_bp,$(EV_BP_TB_LIST),sch_ev_bp_tb,BLOCKS=4000,75))
$(eval $(call cov_unit,ev_mp,$(EV_MP_TB_LIST),sch_ev_mp_tb,BLOCKS=6000,65))
$(eval $(call cov_unit,ev_xform,$(EV_XFORM_TB_LIST),sch_ev_xform_tb,BLOCKS=4000,75))
$(eval $(call cov_unit,fifo_d5,$(FIFO_TB_LIST),sch_fifo_tb,DEPTH=5,7))
$(eval $(call cov_unit,fm_agent,$(FM_AGENT_TB_LIST),sch_fm_agent_tb,MODE=0,17))
$(eval $(call cov_unit,ingest,$(INGEST_TB_LIST),sch_ingest_tb,SCENARIO=3,51))
$(eval $(call cov_unit,loop,$(LOOP_TB_LIST),sch_loop_tb,SCENARIO=0 FRAMES=3,51))
$(eval $(call cov_unit,dpcm_step,$(STEP_TB_LIST),sch_dpcm_step_tb,,53))
$(eval $(call cov_unit,mux,$(MUX_TB_LIST),sch_mux_tb,SCENARIO=0 FRAMES=8,75))
$(eval $(call cov_unit,ram_tiled,$(RAM_TB_LIST),sch_ram_sp_tb,WIDTH=100 DEPTH=1100,8))
$(eval $(call cov_unit,regs,$(REGS_TB_LIST),sch_regs_tb,SCH_HAS_10BIT=1,26))

# =============================================================================
# Merge and report
# =============================================================================

COVERAGE_DATA = $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DIR)/data/$(run).dat)

coverage-data: $(COVERAGE_DATA)

# Old data is removed first, so every figure comes from this call's runs.
coverage: check-configs
	rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/obj/tb.*.done
	$(MAKE) --no-print-directory -j$(COVERAGE_JOBS) coverage-data
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)
	$(PYTHON) $(COVERAGE_REPORT) --data $(COVERAGE_DIR)/merged.dat \
	  --design $(DESIGN_LIST) $(LIBRARY_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(COVERAGE_PLAN) --cover-module $(COVERAGE_MODULE) --target $(COVERAGE_TARGET) \
	  --out $(COVERAGE_DIR)/report.txt
