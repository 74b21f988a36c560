# =============================================================================
# Makefile : lint, test and elaboration of the design
# =============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all

include tools/tools.mk

BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

# =============================================================================
# Sources
# =============================================================================

DESIGN_LIST  := rtl/sch.f
LIBRARY_LIST := rtl/sch_lib.f
CHECKER_LIST := rtl/chk/sch_chk.f
MODEL_LIST   := dv/models/models.f
WAIVERS      := lint/waivers.vlt

MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist

list_files = $(filter %.sv %.v,$(shell sed -e 's/\#.*//' -e 's://.*::' $(1) 2>/dev/null))

# =============================================================================
# Tops and builds
# =============================================================================

PARAMETERS_default := SCH_HAS_10BIT=1 SCH_HAS_BP=1
PARAMETERS_no10    := SCH_HAS_10BIT=0 SCH_HAS_BP=1
PARAMETERS_nobp    := SCH_HAS_10BIT=1 SCH_HAS_BP=0
PARAMETERS_alone   :=

# Until the top exists, each library module is checked alone with its own
# default parameters.
ifneq ($(wildcard rtl/sch_top.sv),)
TOPS      ?= sch_top
TOP_LIST  ?= $(DESIGN_LIST)
BUILDS    ?= default no10 nobp
else
TOPS      ?= $(basename $(notdir $(call list_files,$(LIBRARY_LIST))))
TOP_LIST  ?= $(LIBRARY_LIST)
BUILDS    ?= alone
endif

CONFIGS := $(foreach top,$(TOPS),$(foreach build,$(BUILDS),$(top).$(build)))

top_of        = $(word 1,$(subst ., ,$(1)))
parameters_of = $(PARAMETERS_$(word 2,$(subst ., ,$(1))))

.PHONY: all lint elab test test-list mutants clean versions check-configs FORCE

all: lint test elab

check-configs:
	@test -n "$(strip $(CONFIGS))" || { echo "no top to check in $(TOP_LIST)"; exit 1; }
	@for list in $(TOP_LIST) $(CHECKER_LIST) $(MODEL_LIST) $(WAIVERS); do \
	  test -f $$list || { echo "missing $$list"; exit 1; }; done

# =============================================================================
# Lint
# =============================================================================

lint: check-configs $(addprefix lint-,$(CONFIGS))

lint-%: check-configs
	@echo "lint $(call top_of,$*) $(call parameters_of,$*)"
	$(VERILATOR) --lint-only -Wall $(WAIVERS) \
	  -f $(TOP_LIST) -f $(CHECKER_LIST) -f $(MODEL_LIST) \
	  --top $(call top_of,$*) $(addprefix -G,$(call parameters_of,$*))
	$(SLANG) -q -Werror \
	  -f $(TOP_LIST) -f $(CHECKER_LIST) -f $(MODEL_LIST) \
	  --top $(call top_of,$*) $(addprefix -G ,$(call parameters_of,$*))

# =============================================================================
# Elaboration
# =============================================================================

elab: check-configs $(addprefix elab-,$(CONFIGS))

elab-%: check-configs
	@echo "elab $(call top_of,$*) $(call parameters_of,$*)"
	$(call elab_cmd,$(TOP_LIST),$(call top_of,$*),$(call parameters_of,$*),$(MACROS),$(call list_files,$(MODEL_LIST)))

# =============================================================================
# Tests
# =============================================================================

# Every test prints a line starting with PASS when it succeeds. Unit test
# fragments add to UNIT_TESTS, the top-level one to TOP_TESTS, and each
# defines TEST_<name>, the command of its test.
UNIT_TESTS :=
TOP_TESTS  ?=

include $(wildcard dv/unit/*/test.mk dv/tb/test.mk)
include dv/model/model.mk
include dv/formal/formal.mk

# The reference model's self-test, and the image quality targets measured
# with it over the image set at full size. Each builds in its own folder.
UNIT_TESTS += model_selftest model_quality

TEST_model_selftest = $(MAKE) --no-print-directory -s model-test \
  MODEL_BUILD=$(BUILD)/model-selftest && echo "PASS model self-test"
TEST_model_quality = $(MAKE) --no-print-directory -s model-quality BUILD=$(BUILD)/quality \
  MODEL_BUILD=$(BUILD)/quality/model && echo "PASS image quality targets"

TEST_TIMEOUT ?= 900
TEST_JOBS    ?= $(shell nproc)

# make test and make coverage run TEST_JOBS jobs at once unless -j is given.
ifneq ($(filter test coverage,$(MAKECMDGOALS)),)
ifeq ($(filter -j%,$(MAKEFLAGS))$(findstring --jobserver,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(TEST_JOBS)
endif
endif

TESTS := $(UNIT_TESTS) $(TOP_TESTS)

# Tests start in this order of kinds, so that the longest are not left for
# the end of a parallel run.
TEST_ORDER := %_verilator model_% tb_throughput_% tb_%

# $(call order_by,PATTERNS,NAMES)
order_by = $(if $(1),$(filter $(firstword $(1)),$(2)) \
  $(call order_by,$(wordlist 2,99,$(1)),$(filter-out $(firstword $(1)),$(2))),$(2))

test_verdict = $(BUILD)/tests/$(1).verdict

# Each test is a target of its own, so that the tests share the job slots of
# make -j with every other target of the call. A verdict is written for a
# failed test as well, and the tally then fails the target. A runner that
# stops leaves no verdict, which the tally counts as a failure, so that the
# tally of the other tests is still printed.
test: $(foreach name,$(call order_by,$(TEST_ORDER),$(TESTS)),$(call test_verdict,$(name)))
	$(PYTHON) dv/run_tests.py --logs $(BUILD)/tests --known dv/known_issues.txt --tally $(TESTS)

$(call test_verdict,%): FORCE
	@rm -f $@
	+@$(PYTHON) dv/run_tests.py --logs $(BUILD)/tests --timeout $(TEST_TIMEOUT) --one $* || true

# Tests run by their own scheduler, at most TEST_JOBS at once
test-list:
	+$(PYTHON) dv/run_tests.py --logs $(BUILD)/tests --jobs $(TEST_JOBS) \
	  --timeout $(TEST_TIMEOUT) --known dv/known_issues.txt $(TESTS)

# =============================================================================
# Verilator
# =============================================================================

# Every Verilator test builds with coverage counters on, so that one build
# and one run serve the test and the coverage measurement at once. The C++ is
# compiled without optimization, because the runs are short and the optimizer
# more than doubles the compile time. The compile is a make call of
# its own, which shares the job slots.
VERILATOR_CXX := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# $(call verilator_build,FOLDER,FILE_LIST,TOP,PARAMETERS)
verilator_build = mkdir -p $(1) && \
  { $(VERILATOR) --main --exe --timing --assert $(COVERAGE_FLAGS) -Wno-fatal \
  -f $(2) --top $(3) $(addprefix -G,$(4)) -Mdir $(1) && \
  $(MAKE) --no-print-directory -C $(1) -f V$(3).mk $(VERILATOR_CXX); } \
  > $(1).log 2>&1 || { tail -n 20 $(1).log; exit 1; }

# The run writes its coverage to $(BUILD)/verilator/NAME/coverage.dat, which
# make coverage takes for the test named NAME_verilator.
# $(call verilator_cmd,FILE_LIST,TOP,SEED,PARAMETERS,NAME)
verilator_cmd = $(call verilator_build,$(BUILD)/verilator/$(5),$(1),$(2),$(4)) && \
  rm -f $(BUILD)/verilator/$(5)/coverage.dat && \
  $(BUILD)/verilator/$(5)/V$(2) +seed=$(3) \
  +verilator+coverage+file+$(BUILD)/verilator/$(5)/coverage.dat

include dv/coverage.mk

run-%:
	$(if $(TEST_$*),,$(error no command defined for test $*))
	$(TEST_$*)

# =============================================================================
# Mutants
# =============================================================================

# RTL files whose unit tests have joined CI, by file stem
MUTANT_UNITS ?= sch_ingest_frame sch_ingest_blocks sch_ev_mp sch_decide sch_ent_enc \
  sch_mux_comb sch_fm_agent_burst sch_fm_agent_rows sch_fm_agent_wr sch_regs_cfg sch_regs_apb \
  sch_dec_recon sch_dec_out sch_dec_parse_seq sch_dec_parse_demux \
  sch_ev_xform sch_ev_bp sch_dec_recon_prep sch_dec_recon_above sch_ev_dpcm \
  sch_dec_recon_wave sch_enc_nbr sch_enc_nbr_pred sch_dec_parse_ctx_store sch_mux_context sch_cand_hold \
  sch_dec_parse_rate sch_dec_parse_fetch sch_dec_parse_buffer sch_dec_parse sch_dec_parse_pkg
MUTANT_TABLE ?= dv/mutants/table.tsv
MUTANT_JOBS  ?= 4

# Under make -j each mutant beyond the first takes a job slot of the call.
mutants:
	+$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) $(MUTANT_UNITS)

# =============================================================================
# Layout
# =============================================================================

include tools/pnr.mk syn/pnr/pnr.mk

# =============================================================================
# Housekeeping
# =============================================================================

versions:
	@$(tool_versions)
	@$(VERILATOR) --version
	@$(SLANG) --version

clean:
	rm -rf $(BUILD)/tests $(BUILD)/verilator $(BUILD)/mutants

FORCE:
