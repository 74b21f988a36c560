# =============================================================================
# test.mk : top-level tests of sch_top
# =============================================================================

TB_LIST       := dv/tb/tb.f
TB_IMAGE_SIZE := 256x64
TB_IMAGES      = $(BUILD)/tb/images/$(TB_IMAGE_SIZE)
TB_MANIFEST    = $(TB_IMAGES)/manifest.tsv
TB_IMAGE_TOOL := dv/tests/cases/make_images.py

# Set to 1 for the long runs as well
TB_LONG ?= 0

# Encoder modes the scoreboards expect, as a mask of the model's modes
# (1 transform, 2 DPCM, 4 block prediction, 8 midpoint, 16 flat/two-color).
# Every scenario without a mask of its own follows it.
TB_MODES ?= 31

# =============================================================================
# Test definitions
# =============================================================================

# $(call tb_sim,SCENARIO,BUILD,SEED,RANDOM_START_MODULE,MODES)
tb_sim = $(call sim_cmd,$(TB_LIST),tb,$(3), \
  $(PARAMETERS_$(2)) TEST=\"$(1)\" IMAGES=\"$(TB_IMAGES)\" MODES=$(or $(5),$(TB_MODES)),$(4))

# Every scenario runs twice: from unknown values, and with sch_top started
# from a random two-state value drawn from a second seed.
# $(call tb_test,NAME,SCENARIO,BUILD,SEED[,MODES])
define tb_test
TB_TESTS += tb_$(1) tb_$(1)_rs
TEST_tb_$(1)    = $$(call tb_sim,$(2),$(3),$(4),,$(5))
TEST_tb_$(1)_rs = $$(call tb_sim,$(2),$(3),$(4)0,sch_top,$(5))
endef

# $(call tb_test_once,NAME,SCENARIO,BUILD,SEED,RANDOM_START_MODULE[,MODES])
define tb_test_once
TB_TESTS += tb_$(1)
TEST_tb_$(1) = $$(call tb_sim,$(2),$(3),$(4),$(5),$(6))
endef

TB_TESTS :=

$(eval $(call tb_test,regs,regs,default,101))
$(eval $(call tb_test,cfg_check,cfg_check,default,102))
$(eval $(call tb_test,rate6,rate6,default,103))
$(eval $(call tb_test,rate8,rate8,default,104))
$(eval $(call tb_test,rate10,rate10,default,105))
$(eval $(call tb_test,slices,slices,default,106))
$(eval $(call tb_test,last_slice,last_slice,default,107))
$(eval $(call tb_test,wide_slice,wide_slice,default,130))
$(eval $(call tb_test,min_slice,min_slice,default,108))
$(eval $(call tb_test,flat_two,flat_two,default,109))
$(eval $(call tb_test,noise,noise,default,110))
$(eval $(call tb_test,extremes,extremes,default,111))
$(eval $(call tb_test,last_edge,last_edge,default,135))
$(eval $(call tb_test,framing,framing,default,112))
$(eval $(call tb_test,enable,enable,default,119))
$(eval $(call tb_test,framing_random,framing_random,default,127))
$(eval $(call tb_test,axi_errors,axi_errors,default,113))
$(eval $(call tb_test,gaps,gaps,default,114))
$(eval $(call tb_test,reset,reset,default,115))
$(eval $(call tb_test,dec_reset,dec_reset,default,136))
$(eval $(call tb_test,dec_reset_left,dec_reset_left,default,137))
$(eval $(call tb_test,partial,partial,default,116))
$(eval $(call tb_test,partial_random,partial_random,default,128))
$(eval $(call tb_test,reset_random,reset_random,default,129))
$(eval $(call tb_test,reset_pulse,reset_pulse,default,166))
$(eval $(call tb_test,reset_zero_fill,reset_zero_fill,default,167))
$(eval $(call tb_test,format_change,format_change,default,117))
$(eval $(call tb_test,concurrent,concurrent,default,120))
$(eval $(call tb_test,dec_wait,dec_wait,default,133))
$(eval $(call tb_test,format_dec_en_late,format_dec_en_late,default,162))
$(eval $(call tb_test,format_dec_en_clear,format_dec_en_clear,default,163))
$(eval $(call tb_test,format_dec_en_early,format_dec_en_early,default,164))
$(eval $(call tb_test,format_hold_status,format_hold_status,default,165))
$(eval $(call tb_test,decode_full,decode_full,default,118))
$(eval $(call tb_test,corrupt,corrupt,default,138))
$(eval $(call tb_test,corrupt_any,corrupt_any,default,139))
$(eval $(call tb_test,corrupt_wide,corrupt_wide,default,140))
$(eval $(call tb_test,random_1,random,default,121))
$(eval $(call tb_test,random_2,random,default,122))
$(eval $(call tb_test,random_3,random,default,123))
$(eval $(call tb_test,no10_regs,regs,no10,131))
$(eval $(call tb_test,no10,no10,no10,132))
$(eval $(call tb_test,nobp_regs,regs,nobp,141))
$(eval $(call tb_test,nobp_rate8,rate8,nobp,142))
$(eval $(call tb_test,nobp_bp_unsupported,bp_unsupported,nobp,143))

# Corner cases of the requirements in the builds without 10-bit samples and
# without block prediction
$(eval $(call tb_test,no10_noise,noise,no10,181))
$(eval $(call tb_test,no10_last_edge,last_edge,no10,182))
$(eval $(call tb_test,no10_last_slice,last_slice,no10,183))
$(eval $(call tb_test,no10_extremes,extremes,no10,184))
$(eval $(call tb_test,no10_partial,partial,no10,185))
$(eval $(call tb_test,nobp_noise,noise,nobp,191))
$(eval $(call tb_test,nobp_last_edge,last_edge,nobp,192))
$(eval $(call tb_test,nobp_last_slice,last_slice,nobp,193))
$(eval $(call tb_test,nobp_extremes,extremes,nobp,194))
$(eval $(call tb_test,nobp_partial,partial,nobp,195))
$(eval $(call tb_test,throughput_480,throughput_480,default,151))
$(eval $(call tb_test_once,throughput_64,throughput_64,default,152))
$(eval $(call tb_test,throughput_1912,throughput_1912,default,154))
$(eval $(call tb_test,throughput_72,throughput_72,default,155))
$(eval $(call tb_test_once,throughput_1912_flat,throughput_1912_flat,default,156))
$(eval $(call tb_test_once,throughput_1912_cap,throughput_1912_cap,default,157))
$(eval $(call tb_test_once,throughput_64_cap,throughput_64_cap,default,158))

# Decoder rate on memory filled by the model, without the encoder
$(eval $(call tb_test,dec_rate_72,dec_rate_72,default,148))
$(eval $(call tb_test,dec_rate_72_1080,dec_rate_72_1080,default,149))
$(eval $(call tb_test,dec_rate_1912,dec_rate_1912,default,150))
$(eval $(call tb_test,dec_rate_200,dec_rate_200,default,168))
$(eval $(call tb_test,dec_rate_248,dec_rate_248,default,169))
$(eval $(call tb_test,dec_rate_sweep_1,dec_rate_sweep,default,172))
$(eval $(call tb_test,dec_rate_sweep_2,dec_rate_sweep,default,173))
$(eval $(call tb_test,dec_rate_sweep_3,dec_rate_sweep,default,174))
$(eval $(call tb_test,dec_rate_spr30,dec_rate_spr30,default,175))
$(eval $(call tb_test,dec_rate_spr2,dec_rate_spr2,default,176))
$(eval $(call tb_test,dec_rate_spr45,dec_rate_spr45,default,177))
$(eval $(call tb_test,dec_rate_spr17,dec_rate_spr17,default,178))
$(eval $(call tb_test,dec_rate_dense_start,dec_rate_dense_start,default,179))
$(eval $(call tb_test,dec_rate_dense_rows,dec_rate_dense_rows,default,186))
$(eval $(call tb_test,dec_rate_dense_narrow,dec_rate_dense_narrow,default,196))
$(eval $(call tb_test,dec_rate_dense_sweep_1,dec_rate_dense_sweep,default,187))
$(eval $(call tb_test,dec_rate_dense_sweep_2,dec_rate_dense_sweep,default,188))
$(eval $(call tb_test,dec_rate_dense_sweep_3,dec_rate_dense_sweep,default,189))
$(eval $(call tb_test,dec_rate_cap_rows,dec_rate_cap_rows,default,190))

# Decoder back to back on read data in short runs with long pauses
$(eval $(call tb_test,dec_back_to_back_paced,dec_back_to_back_paced,default,201))
$(eval $(call tb_test,dec_paced_random_1,dec_paced_random,default,202))
$(eval $(call tb_test,dec_paced_random_2,dec_paced_random,default,203))

# Corner cases of the storage cuts
$(eval $(call tb_test,throughput_1912_co,throughput_1912_co,default,144))
$(eval $(call tb_test,throughput_narrow,throughput_narrow,default,145))
$(eval $(call tb_test,odd_line_end,odd_line_end,default,146))
$(eval $(call tb_test,no_fill,no_fill,default,147))

# Every mode on the rate8 frames, once, from a random start of sch_top
$(eval $(call tb_test_once,full_mask,rate8,default,161,sch_top,31))

# The scenario of the gate-level runs (make pnr-gls-top), on the RTL
$(eval $(call tb_test_once,gls_frame,gls_frame,default,301))

ifeq ($(TB_LONG),1)
$(eval $(call tb_test_once,throughput_64_rs,throughput_64,default,1520,sch_top))
$(eval $(call tb_test,throughput_flat,throughput_flat,default,153))
$(eval $(call tb_test,random_4,random,default,124))
$(eval $(call tb_test,random_5,random,default,125))
$(eval $(call tb_test,random_6,random,no10,126))
endif

# Verilator builds and runs one scenario, ahead of coverage.
TB_TESTS += tb_rate8_verilator
TEST_tb_rate8_verilator = $(call verilator_cmd,$(TB_LIST),tb,171, \
  $(PARAMETERS_default) TEST=\"rate8\" IMAGES=\"$(TB_IMAGES)\" MODES=$(TB_MODES),tb_rate8)

# The tests join the set once the design list holds the top, and until then
# make test says so.
ifneq ($(filter %sch_top.sv,$(call list_files,$(DESIGN_LIST))),)
TOP_TESTS += $(TB_TESTS)
else ifneq ($(filter test,$(MAKECMDGOALS)),)
$(info note: $(DESIGN_LIST) lists no sch_top.sv, so the top-level tests do not run)
endif

# =============================================================================
# Test images
# =============================================================================

# Every test needs the image set. Tests run as parallel make calls, so the
# set is written under a lock and only by the first of them.
$(addprefix run-,$(TB_TESTS)): $(TB_MANIFEST)

$(TB_MANIFEST): $(TB_IMAGE_TOOL)
	@mkdir -p $(BUILD)/tb
	flock $(BUILD)/tb/images.lock sh -c 'test $@ -nt $(TB_IMAGE_TOOL) || \
	  $(PYTHON) $(TB_IMAGE_TOOL) --size $(TB_IMAGE_SIZE) --quiet $(TB_IMAGES)'

# Noise near the cost cap at 10 bpp, beside the image set
TB_CAP_NOISE      = $(TB_IMAGES)/capnoise10.ppm
TB_CAP_NOISE_TOOL := dv/tests/cases/make_noise.py

$(addprefix run-,$(filter tb_corrupt_wide% tb_throughput_%_cap,$(TB_TESTS))): $(TB_CAP_NOISE)

$(TB_CAP_NOISE): $(TB_CAP_NOISE_TOOL) $(TB_MANIFEST)
	flock $(BUILD)/tb/images.lock $(PYTHON) $(TB_CAP_NOISE_TOOL) --size $(TB_IMAGE_SIZE) $@

# Co noise in two runs of blocks of the 1912-pixel slices at 10 bpp, and
# 8-bit noise that spends small slices up to their last slots
TB_CO_NOISE          = $(TB_IMAGES)/conoise10.ppm
TB_CO_NOISE_TOOL     := dv/tests/cases/make_co_noise.py
TB_BUDGET_NOISE      = $(TB_IMAGES)/budgetnoise8.ppm
TB_BUDGET_NOISE_TOOL := dv/tests/cases/make_budget_noise.py

$(addprefix run-,$(filter tb_throughput_1912_co%,$(TB_TESTS))): $(TB_CO_NOISE)
$(addprefix run-,$(filter tb_odd_line_end% tb_no_fill%,$(TB_TESTS))): $(TB_BUDGET_NOISE)

$(TB_CO_NOISE): $(TB_CO_NOISE_TOOL) $(TB_MANIFEST)
	flock $(BUILD)/tb/images.lock $(PYTHON) $(TB_CO_NOISE_TOOL) --size 1920x64 $@

$(TB_BUDGET_NOISE): $(TB_BUDGET_NOISE_TOOL) $(TB_MANIFEST)
	flock $(BUILD)/tb/images.lock $(PYTHON) $(TB_BUDGET_NOISE_TOOL) --size 1920x96 $@
