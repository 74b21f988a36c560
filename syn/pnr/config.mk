# =============================================================================
# config.mk : flow settings shared by every unit
# =============================================================================

# The caller sets PNR_UNIT, PNR_TOP, PNR_NETLIST, PNR_SDC and PNR_MACROS.

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# =============================================================================
# Netlist and constraints
# =============================================================================

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# =============================================================================
# Corners
# =============================================================================

export CORNERS = slow fast

# =============================================================================
# SRAM macros
# =============================================================================

SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export ADDITIONAL_LEFS      = $(foreach macro,$(PNR_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(PNR_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(PNR_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(PNR_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       = $(foreach macro,$(PNR_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# =============================================================================
# Floorplan and placement
# =============================================================================

# The units bring thousands of ports out, so pins may take every track. Where
# pins on every track of the left and right edges crowd, the router leaves
# Metal2 spacing faults at them, so the widest units keep every other track
# free, and the decision unit and the neighbour store get a larger core to hold
# their pins.
PNR_UTILIZATION_sch_decide  = 13
PNR_UTILIZATION_sch_enc_nbr = 14
PNR_PIN_TRACKS_sch_decide   = 2
PNR_PIN_TRACKS_sch_enc_nbr  = 2
PNR_PIN_TRACKS_sch_ev_bp    = 2
PNR_PIN_TRACKS_sch_ev_dpcm  = 2

export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION_$(PNR_UNIT)),40)
export PLACE_DENSITY    ?= 0.60
export PLACE_PINS_ARGS   = -min_distance $(or $(PNR_PIN_TRACKS_$(PNR_UNIT)),1) -min_distance_in_tracks

# =============================================================================
# Timing repair and fill
# =============================================================================

# The kit needs 0.2 ns of hold margin. A unit whose routing cannot close with
# it gets the largest margin that closes. In the decision unit, hold cells on
# the shared end of its loop paths cost setup slack after routing, so its
# repair keeps more setup margin. Its hold slack also fell by 0.27 ns from the
# repair to the routed layout, at inputs whose registers sit at the end of a
# deep clock tree, so its repair keeps more hold margin too. A margin of 0.4 ns
# cost it 0.14 ns of setup slack.
PNR_SETUP_MARGIN_sch_decide = 0.20
PNR_HOLD_MARGIN_sch_decide  = 0.30

export HOLD_SLACK_MARGIN  = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),0.20)
export SETUP_SLACK_MARGIN = $(or $(PNR_SETUP_MARGIN_$(PNR_UNIT)),0.05)
export TNS_END_PERCENT    = 100
export USE_FILL           = 1

# =============================================================================
# Power grid
# =============================================================================

ifneq ($(strip $(PNR_MACROS)),)
export PDN_TCL := $(dir $(lastword $(MAKEFILE_LIST)))pdn.tcl
endif
