# =============================================================================
# synth.mk : synthesis at the slow corner with a timing verdict
# =============================================================================

SYNTH_SCRIPTS := $(dir $(lastword $(MAKEFILE_LIST)))

SYNTH_BUILD      ?= default
SYNTH_TOP        ?= sch_top
SYNTH_LIST       ?= $(DESIGN_LIST)
SYNTH_SDC        ?= syn/sch_top.sdc
SYNTH_PARAMETERS ?= $(PARAMETERS_$(SYNTH_BUILD))
SYNTH_RESET      ?= rst_n
SYNTH_DIR        ?= $(BUILD)/synth/$(SYNTH_TOP).$(SYNTH_BUILD)
SYNTH_THREADS    ?= $(shell nproc)
SYNTH_ALLOW_MISS ?= 0
SYNTH_KEEP       ?=

# =============================================================================
# Libraries
# =============================================================================

SYNTH_PDK    ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_CORNER ?= slow_1p08V_125C
SYNTH_MACROS ?= $(MACROS)

# The standard cells must come first, because the first library sets the units.
SYNTH_LIBS ?= $(SYNTH_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib \
  $(foreach macro,$(SYNTH_MACROS),$(SYNTH_PDK)/sg13g2_sram/lib/$(macro)_$(SYNTH_CORNER).lib)

# The technology LEF gives the wire estimate in place of a wire-load model.
SYNTH_LEF ?= $(SYNTH_PDK)/sg13g2_stdcell/lef/sg13g2_tech.lef

# =============================================================================
# Synthesis
# =============================================================================

.PHONY: synth

synth:
	@case "$(SYNTH_BUILD)" in default|no10|nobp) ;; \
	  *) echo "SYNTH_BUILD must be default, no10 or nobp"; exit 1 ;; esac
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@for file in $(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_LIBS) $(SYNTH_LEF); do \
	  test -f $$file || { echo "missing $$file"; exit 1; }; done
	@test -n "$(strip $(call list_files,$(SYNTH_LIST)))" || { echo "no sources in $(SYNTH_LIST)"; exit 1; }
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesis of $(SYNTH_TOP) ($(SYNTH_BUILD)), log in $(SYNTH_DIR)/synth.log"
	@$(SYNTH_TOOL) $(SYNTH_SCRIPTS)synth.tcl \
	  -top $(SYNTH_TOP) -out $(SYNTH_DIR) -sdc $(SYNTH_SDC) \
	  -reset $(SYNTH_RESET) -threads $(SYNTH_THREADS) \
	  $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEF)) \
	  $(addprefix -parameter ,$(SYNTH_PARAMETERS)) \
	  $(addprefix -keep ,$(SYNTH_KEEP)) \
	  -- $(call list_files,$(SYNTH_LIST)) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/synth.log; echo "synthesis failed, log in $(SYNTH_DIR)/synth.log"; exit 1; }
	@$(PYTHON) $(SYNTH_SCRIPTS)synth_summary.py $(SYNTH_DIR)/synth.log \
	  --title "synthesis of $(SYNTH_TOP) ($(SYNTH_BUILD))" --out $(SYNTH_DIR)/summary.txt \
	  $(if $(filter 1,$(SYNTH_ALLOW_MISS)),--allow-miss)
