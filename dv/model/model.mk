# =============================================================================
# model.mk : build and self-test of the reference model
# =============================================================================

BUILD       ?= build
MODEL_DIR   ?= dv/model
MODEL_BUILD ?= $(BUILD)/model
MODEL_CXX   ?= g++
MODEL_FLAGS ?= -std=c++17 -O2 -Wall -Wextra

QUALITY_SIZE     ?= 1920x1080
QUALITY_SETTINGS ?=

MODEL_HEADER := $(MODEL_DIR)/sch_model.h
MODEL_OBJECT := $(MODEL_BUILD)/sch_model.o
MODEL_TOOL   := $(MODEL_BUILD)/sch_fbc
MODEL_TESTER := $(MODEL_BUILD)/model_test

.PHONY: model model-test model-quality

model: $(MODEL_TOOL) $(MODEL_TESTER)

model-test: $(MODEL_TESTER)
	$(MODEL_TESTER)

model-quality: $(MODEL_TOOL)
	BUILD=$(abspath $(BUILD)) $(MODEL_DIR)/../tests/quality.sh $(QUALITY_SIZE) "$(QUALITY_SETTINGS)"

$(MODEL_OBJECT): $(MODEL_DIR)/sch_model.cpp $(MODEL_HEADER)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -c $< -o $@

$(MODEL_TOOL): $(MODEL_DIR)/sch_fbc.cpp $(MODEL_OBJECT) $(MODEL_HEADER)
	$(MODEL_CXX) $(MODEL_FLAGS) $< $(MODEL_OBJECT) -o $@

$(MODEL_TESTER): $(MODEL_DIR)/model_test.cpp $(MODEL_OBJECT) $(MODEL_HEADER)
	$(MODEL_CXX) $(MODEL_FLAGS) $< $(MODEL_OBJECT) -o $@
