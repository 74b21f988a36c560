# =============================================================================
# tools.mk : command lines of the simulator, synthesis and layout tools
# =============================================================================

SIM_TOOL   ?= poppy
SYNTH_TOOL ?= gatesyn
PNR_TOOL   ?= laypnr
EQUIV_TOOL ?= eqcheck

# =============================================================================
# Simulation
# =============================================================================

# $(call sim_cmd,FILE_LIST,TOP,SEED,PARAMETERS,RANDOM_START_MODULE)
# Runs with assertions on, keeps its build in the build folder, and exits
# non-zero on $error, $fatal or a failed
# assertion. With RANDOM_START_MODULE set, every instance of that module starts
# from a two-state random state drawn from SEED; elsewhere values start at x.
sim_cmd = $(SIM_TOOL) sim -f $(1) --top $(2) --seed $(3) +seed=$(3) \
  --cache $(BUILD)/sim-cache/$(2)-$(3) \
  $(addprefix -G,$(4)) \
  $(if $(strip $(5)),--two-state=random:$(3) --two-state-module $(strip $(5)))

# =============================================================================
# Elaboration lint
# =============================================================================

# $(call elab_cmd,FILE_LIST,TOP,PARAMETERS,BLACK_BOXES,TRUSTED_FILES)
# Refuses latches, combinational loops, undriven and multiply driven nets.
# The black boxes must be declared in the trusted files, which are not judged.
elab_cmd = $(SYNTH_TOOL) lint --top $(2) --rules chip --no-latches \
  $(addprefix -G,$(3)) \
  $(addprefix --blackbox ,$(4)) \
  $(addprefix --ours ,$(5)) \
  -f $(1)

# =============================================================================
# Versions
# =============================================================================

tool_versions = for tool in $(SIM_TOOL) $(SYNTH_TOOL) $(PNR_TOOL) $(EQUIV_TOOL); do \
  $$tool --version; done

# =============================================================================
# Synthesis
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))synth.mk
