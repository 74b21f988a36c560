# =============================================================================
# pnr.mk : layout of the design unit by unit
# =============================================================================

PNR_SCRIPTS := $(dir $(lastword $(MAKEFILE_LIST)))

PNR_UNITS  ?= sch_regs sch_ingest sch_enc_nbr sch_ev_mp sch_ev_xform sch_ev_bp sch_ev_dpcm \
  sch_decide sch_ent_enc sch_mux sch_fm_agent sch_dec_parse sch_dec_recon sch_dec_out
PNR_ROOT   ?= $(BUILD)/pnr
PNR_SDC    ?= syn/sch_top.sdc
PNR_CONFIG := $(abspath $(PNR_SCRIPTS)config.mk)

# =============================================================================
# Libraries
# =============================================================================

PNR_KIT  ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_SRAM := $(PNR_KIT)/sg13g2_sram

# The standard cells come first, because the first library sets the units.
PNR_SLOW_LIBS := $(PNR_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach macro,$(MACROS),$(PNR_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
PNR_FAST_LIBS := $(PNR_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
  $(foreach macro,$(MACROS),$(PNR_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)
PNR_LEF := $(PNR_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef

PNR_SOURCES = $(call list_files,$(DESIGN_LIST))

# =============================================================================
# Equivalence
# =============================================================================

# The proof takes two steps, which a large unit needs. The synthesized netlist
# is proved equal to the RTL, guided by the stages of synthesis, and the routed
# netlist equal to the synthesized one. Only both together count.
define pnr_equivalence
@rm -rf $(PNR_ROOT)/$*/equiv
@mkdir -p $(PNR_ROOT)/$*/equiv/synth/in $(PNR_ROOT)/$*/equiv/route/in
@echo "pnr $*: synthesized netlist against the RTL, log in $(PNR_ROOT)/$*/equiv/synth/run.log"
@$(call pnr_ref_cmd,$*_pnr,$(PNR_ROOT)/$*/equiv/synth/in/ref.v,$(PNR_SLOW_LIBS),\
  $(PNR_SOURCES) $(PNR_SCRIPTS)$*_pnr.sv) || { echo "pnr $*: reference failed"; exit 1; }
@cp $(PNR_ROOT)/$*/synth/$*_pnr.v $(PNR_ROOT)/$*/equiv/synth/in/net.v
@cp -r $(PNR_ROOT)/$*/synth/stages $(PNR_ROOT)/$*/equiv/synth/in/stages
@$(call pnr_equiv_cmd,$(PNR_ROOT)/$*/equiv/synth,$*_pnr,$(PNR_SLOW_LIBS))
@echo "pnr $*: routed netlist against the synthesized one, log in $(PNR_ROOT)/$*/equiv/route/run.log"
@cp $(PNR_ROOT)/$*/synth/$*_pnr.v $(PNR_ROOT)/$*/equiv/route/in/gold.v
@cp $(PNR_ROOT)/$*/flow/results/ihp-sg13g2/$*/base/6_final.v $(PNR_ROOT)/$*/equiv/route/in/net.v
@$(call pnr_equiv_netlist_cmd,$(PNR_ROOT)/$*/equiv/route,$*_pnr,$(PNR_SLOW_LIBS))
endef

# =============================================================================
# Layout and checks
# =============================================================================

.PHONY: pnr

# Every unit runs, and the target fails if any of them does.
pnr:
	@mkdir -p $(PNR_ROOT)
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	$(PYTHON) $(PNR_SCRIPTS)verdict.py --table $(PNR_ROOT) $(PNR_UNITS) | tee $(PNR_ROOT)/summary.txt; \
	exit $$status

pnr-%:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for file in $(PNR_SCRIPTS)$*_pnr.sv $(PNR_CONFIG) $(PNR_SDC) $(PNR_SLOW_LIBS) \
	  $(PNR_FAST_LIBS) $(PNR_LEF) $(FLOW_HOME)/Makefile; do \
	  test -f $$file || { echo "missing $$file"; exit 1; }; done
	@rm -rf $(PNR_ROOT)/$*
	@mkdir -p $(PNR_ROOT)/$*/synth $(PNR_ROOT)/$*/flow $(PNR_ROOT)/$*/check

	@echo "pnr $*: synthesis, log in $(PNR_ROOT)/$*/synth/synth.log"
	@$(call pnr_synth_cmd,$*_pnr,$(PNR_ROOT)/$*/synth,$(PNR_SDC),$(PNR_SLOW_LIBS),$(PNR_LEF),\
	  $(PNR_SOURCES) $(PNR_SCRIPTS)$*_pnr.sv) || { echo "pnr $*: synthesis failed"; exit 1; }

	@echo "pnr $*: layout, log in $(PNR_ROOT)/$*/flow/flow.log"
	@macros=""; for macro in $(MACROS); do \
	  if grep -qw $$macro $(PNR_ROOT)/$*/synth/$*_pnr.v; then macros="$$macros $$macro"; fi; done; \
	echo "pnr $*: SRAM macros:$${macros:- none}"; \
	$(call pnr_flow_cmd,$(abspath $(PNR_ROOT)/$*/flow),$(PNR_CONFIG),\
	  PNR_UNIT=$* PNR_TOP=$*_pnr PNR_NETLIST=$(abspath $(PNR_ROOT)/$*/synth/$*_pnr.v) \
	  PNR_SDC=$(abspath $(PNR_SDC)) PNR_MACROS="$$macros") || \
	  { tail -n 20 $(PNR_ROOT)/$*/flow/flow.log; echo "pnr $*: layout failed"; exit 1; }

	@echo "pnr $*: routing and timing checks, log in $(PNR_ROOT)/$*/check/check.log"
	@CHECK_RESULTS=$(PNR_ROOT)/$*/flow/results/ihp-sg13g2/$*/base CHECK_OUT=$(PNR_ROOT)/$*/check \
	  SLOW_LIB_FILES="$(PNR_SLOW_LIBS)" FAST_LIB_FILES="$(PNR_FAST_LIBS)" \
	  $(call pnr_check_cmd,$(PNR_SCRIPTS)check.tcl,$(PNR_ROOT)/$*/check/check.log) || \
	  { tail -n 20 $(PNR_ROOT)/$*/check/check.log; echo "pnr $*: checks failed to run"; exit 1; }

	$(pnr_equivalence)

	@$(PYTHON) $(PNR_SCRIPTS)verdict.py $(PNR_ROOT) $*

# The checks and the verdict again, on the layout of an earlier run
pnr-check-%:
	@test -f $(PNR_ROOT)/$*/flow/results/ihp-sg13g2/$*/base/6_final.odb || \
	  { echo "pnr $*: no layout, run make pnr-$* first"; exit 1; }
	@rm -rf $(PNR_ROOT)/$*/check
	@mkdir -p $(PNR_ROOT)/$*/check
	@echo "pnr $*: routing and timing checks, log in $(PNR_ROOT)/$*/check/check.log"
	@CHECK_RESULTS=$(PNR_ROOT)/$*/flow/results/ihp-sg13g2/$*/base CHECK_OUT=$(PNR_ROOT)/$*/check \
	  SLOW_LIB_FILES="$(PNR_SLOW_LIBS)" FAST_LIB_FILES="$(PNR_FAST_LIBS)" \
	  $(call pnr_check_cmd,$(PNR_SCRIPTS)check.tcl,$(PNR_ROOT)/$*/check/check.log) || \
	  { tail -n 20 $(PNR_ROOT)/$*/check/check.log; echo "pnr $*: checks failed to run"; exit 1; }
	@$(PYTHON) $(PNR_SCRIPTS)verdict.py $(PNR_ROOT) $*

# The proof and the verdict again, on the layout of an earlier run
pnr-equiv-%:
	@test -f $(PNR_ROOT)/$*/flow/results/ihp-sg13g2/$*/base/6_final.v || \
	  { echo "pnr $*: no layout, run make pnr-$* first"; exit 1; }
	$(pnr_equivalence)
	@$(PYTHON) $(PNR_SCRIPTS)verdict.py $(PNR_ROOT) $*

# =============================================================================
# Gate-level simulation
# =============================================================================

# Each test runs a unit test against the routed netlist of its unit, which
# make pnr-<unit> must have written. A test gives the unit, the testbench,
# the seed and the parameters of the unit test that it repeats.
PNR_GLS_TESTS ?= regs_default regs_long dec_out_small dec_out_8bit dec_out_reset \
  dec_out_narrow_rate dec_parse_small dec_parse_wave_rate dec_parse_reset dec_parse_wide_random \
  dec_parse_triple_rate dec_parse_paced

PNR_GLS_regs_default        := sch_regs sch_regs_tb 21 SCH_HAS_10BIT=1 SCH_HAS_BP=1
PNR_GLS_regs_long           := sch_regs sch_regs_tb 24 RANDOM_CYCLES=400000
PNR_GLS_dec_out_small       := sch_dec_out sch_dec_out_tb 1 FRAME_W=64 FRAME_H=8
PNR_GLS_dec_out_8bit        := sch_dec_out sch_dec_out_tb 2 FRAME_W=136 FRAME_H=10 DEPTH10=0
PNR_GLS_dec_out_reset       := sch_dec_out sch_dec_out_tb 5 FRAME_W=72 FRAME_H=12 MID_RESET=1
PNR_GLS_dec_out_narrow_rate := sch_dec_out sch_dec_out_tb 10 FRAME_W=64 FRAME_H=16 THROUGHPUT=1
PNR_GLS_dec_parse_small     := sch_dec_parse sch_dec_parse_tb 1 $(DEC_PARSE_SMALL)
PNR_GLS_dec_parse_wave_rate := sch_dec_parse sch_dec_parse_tb 34 $(DEC_PARSE_WAVE) THROUGHPUT=1 FRAMES=1 MODEL=1 \
  WAVE=1 STALL_FREE=1
PNR_GLS_dec_parse_reset     := sch_dec_parse sch_dec_parse_tb 11 $(DEC_PARSE_NARROW) MID_RESET=1
PNR_GLS_dec_parse_wide_random := sch_dec_parse sch_dec_parse_tb 4 $(DEC_PARSE_WIDE) TWO_ROWS=1
PNR_GLS_dec_parse_triple_rate := sch_dec_parse sch_dec_parse_tb 35 $(DEC_PARSE_TRIPLE) THROUGHPUT=1 FRAMES=1 \
  MODEL=1 WAVE=1 STALL_FREE=1
PNR_GLS_dec_parse_paced     := sch_dec_parse sch_dec_parse_tb 90 $(DEC_PARSE_PACED_384) FRAMES=12 MODEL=1 \
  REQUIRE_FULL=1

PNR_CELL_MODELS := $(PNR_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(PNR_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v

# The SRAM models of the kit, in their functional form
PNR_GLS_MODELS_sch_dec_out  := $(PNR_SRAM)/verilog/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
  $(PNR_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
PNR_GLS_DEFINES_sch_dec_out := FUNCTIONAL

# The parser's testbench also runs the reconstruction and output RTL, whose
# macros take the same models.
PNR_GLS_MODELS_sch_dec_parse  := $(foreach macro,$(MACROS),$(PNR_SRAM)/verilog/$(macro).v) \
  $(PNR_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
PNR_GLS_DEFINES_sch_dec_parse := FUNCTIONAL

pnr_gls_unit       = $(word 1,$(PNR_GLS_$(1)))
pnr_gls_tb         = $(word 2,$(PNR_GLS_$(1)))
pnr_gls_seed       = $(word 3,$(PNR_GLS_$(1)))
pnr_gls_parameters = $(wordlist 4,$(words $(PNR_GLS_$(1))),$(PNR_GLS_$(1)))
pnr_gls_netlist    = $(PNR_ROOT)/$(1)/flow/results/ihp-sg13g2/$(1)/base/6_final.v

.PHONY: pnr-gls

pnr-gls:
	@status=0; for test in $(PNR_GLS_TESTS); do \
	  $(MAKE) --no-print-directory pnr-gls-$$test || status=1; done; \
	for test in $(PNR_GLS_TOP_TESTS); do \
	  $(MAKE) --no-print-directory pnr-gls-top-$$test || status=1; done; \
	exit $$status

pnr-gls-%:
	@test -n "$(PNR_GLS_$*)" || { echo "pnr-gls $*: no such test"; exit 1; }
	@for file in $(call pnr_gls_netlist,$(call pnr_gls_unit,$*)) \
	  $(PNR_SCRIPTS)gls/$(call pnr_gls_unit,$*)_gls.f $(PNR_CELL_MODELS) \
	  $(PNR_GLS_MODELS_$(call pnr_gls_unit,$*)); do \
	  test -f $$file || { echo "missing $$file"; echo "FAIL pnr-gls $*"; exit 1; }; done
	@rm -rf $(PNR_ROOT)/gls/$*
	@mkdir -p $(PNR_ROOT)/gls/$*
	@echo "pnr-gls $*: log in $(PNR_ROOT)/gls/$*/sim.log"
	@status=0; $(call pnr_gls_cmd,$(PNR_SCRIPTS)gls/$(call pnr_gls_unit,$*)_gls.f,$(call pnr_gls_tb,$*),\
	  $(call pnr_gls_seed,$*),$(call pnr_gls_parameters,$*),\
	  $(call pnr_gls_netlist,$(call pnr_gls_unit,$*)),\
	  $(PNR_CELL_MODELS) $(PNR_GLS_MODELS_$(call pnr_gls_unit,$*)),\
	  $(PNR_ROOT)/gls/$*/cache,$(PNR_GLS_DEFINES_$(call pnr_gls_unit,$*))) \
	  > $(PNR_ROOT)/gls/$*/sim.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^PASS ' $(PNR_ROOT)/gls/$*/sim.log; then \
	  echo "PASS pnr-gls $*"; \
	else tail -n 20 $(PNR_ROOT)/gls/$*/sim.log; echo "FAIL pnr-gls $* (exit $$status)"; exit 1; fi

# =============================================================================
# Gate-level simulation of the whole design
# =============================================================================

# The top-level testbench runs on the netlist of make synth (default build),
# which a module of the RTL's name and parameters in gls/ joins to the
# testbench. The reset test holds reset for the one clock that the interface
# datasheet asks. A test gives the seed and the testbench parameters.
PNR_GLS_TOP_TESTS ?= frame reset

PNR_GLS_TOP_frame := 301 TEST=\"gls_frame\"
PNR_GLS_TOP_reset := 302 TEST=\"gls_frame\" RESET_CLOCKS=1

PNR_GLS_TOP_NETLIST ?= $(BUILD)/synth/sch_top.default/sch_top.v
PNR_GLS_TOP_LIST    := $(PNR_SCRIPTS)gls/sch_top_gls.f
PNR_GLS_TOP_MODELS  := $(PNR_CELL_MODELS) \
  $(foreach macro,$(MACROS),$(PNR_SRAM)/verilog/$(macro).v) \
  $(PNR_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v

pnr_gls_top_seed       = $(word 1,$(PNR_GLS_TOP_$(1)))
pnr_gls_top_parameters = $(wordlist 2,$(words $(PNR_GLS_TOP_$(1))),$(PNR_GLS_TOP_$(1))) \
  IMAGES=\"$(TB_IMAGES)\"

.PHONY: pnr-gls-top

pnr-gls-top:
	@status=0; for test in $(PNR_GLS_TOP_TESTS); do \
	  $(MAKE) --no-print-directory pnr-gls-top-$$test || status=1; done; \
	exit $$status

# The netlist's top takes another name, so that the module in gls/ can take
# the RTL's.
pnr-gls-top-%: $(TB_MANIFEST)
	@test -n "$(PNR_GLS_TOP_$*)" || { echo "pnr-gls top-$*: no such test"; exit 1; }
	@for file in $(PNR_GLS_TOP_NETLIST) $(PNR_GLS_TOP_LIST) $(PNR_GLS_TOP_MODELS); do \
	  test -f $$file || { echo "missing $$file"; echo "FAIL pnr-gls top-$*"; exit 1; }; done
	@rm -rf $(PNR_ROOT)/gls/top-$*
	@mkdir -p $(PNR_ROOT)/gls/top-$*
	@sed 's/^module sch_top(/module sch_top_netlist(/' $(PNR_GLS_TOP_NETLIST) \
	  > $(PNR_ROOT)/gls/top-$*/sch_top_netlist.v
	@grep -q '^module sch_top_netlist(' $(PNR_ROOT)/gls/top-$*/sch_top_netlist.v || \
	  { echo "$(PNR_GLS_TOP_NETLIST) holds no module sch_top"; echo "FAIL pnr-gls top-$*"; exit 1; }
	@echo "pnr-gls top-$*: log in $(PNR_ROOT)/gls/top-$*/sim.log"
	@status=0; $(call pnr_gls_cmd,$(PNR_GLS_TOP_LIST),tb,$(call pnr_gls_top_seed,$*),\
	  $(call pnr_gls_top_parameters,$*),$(PNR_ROOT)/gls/top-$*/sch_top_netlist.v,\
	  $(PNR_GLS_TOP_MODELS),$(PNR_ROOT)/gls/top-$*/cache,FUNCTIONAL SCH_TB_NETLIST) \
	  > $(PNR_ROOT)/gls/top-$*/sim.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^PASS ' $(PNR_ROOT)/gls/top-$*/sim.log && \
	  grep -q '^note: control outputs [01]* on the first clock after reset' $(PNR_ROOT)/gls/top-$*/sim.log; then \
	  echo "PASS pnr-gls top-$*"; \
	else tail -n 20 $(PNR_ROOT)/gls/top-$*/sim.log; echo "FAIL pnr-gls top-$* (exit $$status)"; exit 1; fi
