# =============================================================================
# coverage.mk : line, branch and cover-point coverage in Verilator
# =============================================================================

COVERAGE_DIR        = $(BUILD)/coverage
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

.PHONY: coverage coverage-data

# =============================================================================
# Runs of the tests
# =============================================================================

# Every Verilator test builds with coverage on, and its run counts for both
# targets. A test must pass for its data to count.
COVERAGE_TESTS = $(filter %_verilator,$(TESTS))

coverage_test_data = $(BUILD)/verilator/$(patsubst %_verilator,%,$(1))/coverage.dat

# =============================================================================
# Runs of the top-level testbench
# =============================================================================

COVERAGE_RUNS :=

# A run fails the target unless it exits 0 with a PASS line and no FAIL line.
# $(call cov_run_cmd,RUN_NAME,BUILD_NAME,TOP,SEED[,PLUSARGS])
cov_run_cmd = mkdir -p $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs && \
  rm -f $(COVERAGE_DIR)/data/$(1).dat && \
  { $(COVERAGE_DIR)/obj/$(2)/V$(3) +seed=$(4) $(5) \
  +verilator+coverage+file+$(COVERAGE_DIR)/data/$(1).part \
  > $(COVERAGE_DIR)/logs/$(1).log 2>&1 || { echo "FAIL coverage run $(1)"; exit 1; }; } && \
  { grep -q '^PASS' $(COVERAGE_DIR)/logs/$(1).log && ! grep -q '^FAIL' $(COVERAGE_DIR)/logs/$(1).log \
  || { echo "FAIL coverage run $(1): no PASS line"; exit 1; }; } && \
  mv $(COVERAGE_DIR)/data/$(1).part $(COVERAGE_DIR)/data/$(1).dat

# The testbench takes its scenario from +test=NAME, so one build of it per
# build of the design serves every scenario and seed. The build starts its
# runs itself, through a make call that shares the job slots, because make
# would start a target that waits on another only after it has started every
# other target of the call. The build and its runs are remade on every call,
# so every figure comes from this call.
# $(call cov_tb_build,BUILD)
define cov_tb_build
$$(COVERAGE_DIR)/obj/tb.$(1).done: $$(TB_MANIFEST) FORCE
	rm -f $$@
	$$(call verilator_build,$$(COVERAGE_DIR)/obj/tb.$(1),$$(TB_LIST),tb,$$(PARAMETERS_$(1)) IMAGES=\"$$(TB_IMAGES)\" MODES=$$(TB_MODES))
	+$$(if $$(COVERAGE_RUNS_$(1)),$$(MAKE) --no-print-directory \
	  $$(foreach run,$$(COVERAGE_RUNS_$(1)),$$(COVERAGE_DIR)/data/$$(run).dat))
	touch $$@
endef

COVERAGE_BUILDS := default no10 nobp

$(foreach build,$(COVERAGE_BUILDS),$(eval $(call cov_tb_build,$(build))))

# $(call cov_tb,SCENARIO,BUILD,SEEDS)
define cov_tb
COVERAGE_RUNS += $(foreach seed,$(3),tb.$(2).$(1).$(seed))
COVERAGE_RUNS_$(2) += $(foreach seed,$(3),tb.$(2).$(1).$(seed))
$(foreach seed,$(3),$$(COVERAGE_DIR)/data/tb.$(2).$(1).$(seed).dat: FORCE
	$$(call cov_run_cmd,tb.$(2).$(1).$(seed),tb.$(2),tb,$(seed),+test=$(1))
)
endef

# =============================================================================
# Top-level scenarios
# =============================================================================

# Seed 171 of rate8 is the test tb_rate8_verilator.
$(eval $(call cov_tb,rate8,default,104))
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
# Merge and report
# =============================================================================

COVERAGE_DATA = $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DIR)/data/$(run).dat)

COVERAGE_DONE = $(foreach build,$(COVERAGE_BUILDS),$(COVERAGE_DIR)/obj/tb.$(build).done)

coverage-data: $(COVERAGE_DONE)

# A Verilator test that failed, or left no data, fails the target, even where
# it is listed as a known issue.
coverage: check-configs $(COVERAGE_DONE) \
  $(foreach test,$(call order_by,tb_%,$(COVERAGE_TESTS)),$(call test_verdict,$(test)))
	@failed=0; \
	for test in $(COVERAGE_TESTS); do \
	  verdict=$$(sed -n 2p $(BUILD)/tests/$$test.verdict 2>/dev/null || true); \
	  data=$(BUILD)/verilator/$${test%_verilator}/coverage.dat; \
	  [ "$$verdict" = PASS ] || { echo "FAIL coverage run $$test: $${verdict:-no verdict}"; failed=1; continue; }; \
	  [ -s $$data ] || { echo "FAIL coverage run $$test: no data in $$data"; failed=1; }; \
	done; \
	[ $$failed = 0 ]
	mkdir -p $(COVERAGE_DIR)
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA) \
	  $(foreach test,$(COVERAGE_TESTS),$(call coverage_test_data,$(test)))
	$(PYTHON) $(COVERAGE_REPORT) --data $(COVERAGE_DIR)/merged.dat \
	  --design $(DESIGN_LIST) $(LIBRARY_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(COVERAGE_PLAN) --cover-module $(COVERAGE_MODULE) --target $(COVERAGE_TARGET) \
	  --out $(COVERAGE_DIR)/report.txt
