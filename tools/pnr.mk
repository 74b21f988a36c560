# =============================================================================
# pnr.mk : synthesis, layout, equivalence and simulation of one unit
# =============================================================================

PNR_THREADS ?= 2

# =============================================================================
# Synthesis
# =============================================================================

# $(call pnr_synth_cmd,TOP,OUT_DIR,SDC,LIBS,LEF,SOURCES)
# Writes OUT_DIR/TOP.v, the log and the inner stages that guide the proof.
pnr_synth_cmd = $(SYNTH_TOOL) --top $(1) $(addprefix --lib ,$(4)) $(addprefix --lef ,$(5)) \
  --sdc $(3) --same-polarity --reset rst_n --threads $(PNR_THREADS) \
  --stages $(2)/stages -o $(2)/$(1).v $(6) > $(2)/synth.log 2>&1

# =============================================================================
# Layout
# =============================================================================

# $(call pnr_flow_cmd,WORK_DIR,CONFIG,VARIABLES)
# The stock flow runs on the router. It is a make of its own and must not
# inherit the variables of this one.
pnr_flow_cmd = (cd $(1) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(2) WORK_HOME=$(1) \
  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_THREADS) $(3) > $(1)/flow.log 2>&1)

# $(call pnr_check_cmd,SCRIPT,LOG)
pnr_check_cmd = $(PNR_TOOL) -exit $(1) > $(2) 2>&1

# =============================================================================
# Equivalence
# =============================================================================

# $(call pnr_ref_cmd,TOP,OUT_FILE,LIBS,SOURCES)
# Writes the reference, its list of black boxes and its findings.
pnr_ref_cmd = $(SYNTH_TOOL) ref --top $(1) $(addprefix --lib ,$(3)) \
  --findings $(2).findings -o $(2) $(4) > $(2).log 2>&1

# $(call pnr_equiv_cmd,DIR,TOP,LIBS)
# DIR/in holds ref.v with its boxes and findings, net.v and the stages of
# synthesis. Registers are free, and every power-up state of the netlist must
# act as some power-up state of the reference. Where the reference holds x (a
# FIFO read past its last entry), x may take any value, because synthesis
# chose one. The result goes to DIR/result.txt, and only exit 0 counts as
# proved.
pnr_equiv_cmd = (cd -P $(1) && \
  { if grep -Eq '^(x|undriven|full_case|parallel_case) ' in/ref.v.findings; \
    then golden_x=dont_care; else golden_x=free; fi; \
  libs=""; for lib in $(3); do libs="$$libs$${libs:+, }'$$lib'"; done; \
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/ref.v', 'in/ref.v.boxes']" \
    "  - ['in/net.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$(2)'" \
    "verilog_design2_top: '$(2)'" \
    "liberty_files: [$$libs]" \
    "mode: replace" \
    "golden_x: $$golden_x" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    "hints: ['in/stages']" \
    "budget_wall_s: 3600" \
    "threads: $(PNR_THREADS)" \
    "report_json: report.json" \
    "log_file: equiv.log" > job.yaml; \
  status=0; $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || status=$$?; \
  if [ $$status -eq 0 ]; then echo "proved golden_x=$$golden_x" > result.txt; \
  else echo "failed exit=$$status" > result.txt; fi; })

# $(call pnr_equiv_netlist_cmd,DIR,TOP,LIBS)
# DIR/in holds the synthesized netlist gold.v and the routed netlist net.v,
# whose registers are again free. The result goes to DIR/result.txt, and only
# exit 0 counts as proved.
pnr_equiv_netlist_cmd = (cd -P $(1) && \
  { libs=""; for lib in $(3); do libs="$$libs$${libs:+, }'$$lib'"; done; \
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/gold.v']" \
    "  - ['in/net.v']" \
    "verilog_design1_top: '$(2)'" \
    "verilog_design2_top: '$(2)'" \
    "liberty_files: [$$libs]" \
    "mode: replace" \
    "clock: ['clk']" \
    "budget_wall_s: 3600" \
    "threads: $(PNR_THREADS)" \
    "report_json: report.json" \
    "log_file: equiv.log" > job.yaml; \
  status=0; $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || status=$$?; \
  if [ $$status -eq 0 ]; then echo "proved" > result.txt; \
  else echo "failed exit=$$status" > result.txt; fi; })

# =============================================================================
# Gate-level simulation
# =============================================================================

# $(call pnr_gls_cmd,FILE_LIST,TOP,SEED,PARAMETERS,NETLIST,MODELS,CACHE,DEFINES)
# Zero delay: specify blocks and timing checks of the models are off. Files
# without a time unit take 1ns/1ps, the unit of the cell models.
pnr_gls_cmd = $(SIM_TOOL) sim -f $(1) $(5) $(addprefix -v ,$(6)) $(addprefix -D,$(8)) \
  --top $(2) --seed $(strip $(3)) +seed=$(strip $(3)) -nospecify --timescale 1ns/1ps \
  --cache $(7) $(addprefix -G,$(4))
