# ============================================================================
# model.mk : DEFLATE reference model and its self-check
# ============================================================================

DFL_MODEL_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DFL_DV_DIR     := $(abspath $(DFL_MODEL_DIR)/..)
DFL_CASES_DIR  := $(abspath $(DFL_DV_DIR)/../tests/cases)

# Rule targets expand when this file is read, so include it after BUILD_DIR is set
BUILD          ?= default
BUILD_DIR      ?= /tmp/ade_build/dv/dfl/$(BUILD)
CXX            ?= g++

# Sources the harness links as well
DFL_MODEL_SRCS     := $(DFL_MODEL_DIR)/ade_dfl_model.cpp \
                      $(DFL_CASES_DIR)/dfl_corpus.cpp
DFL_MODEL_HDRS     := $(DFL_MODEL_DIR)/ade_dfl_model.h \
                      $(DFL_CASES_DIR)/dfl_corpus.h
DFL_MODEL_INCLUDES := -I$(DFL_MODEL_DIR) -I$(DFL_CASES_DIR)

DFL_MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra $(DFL_MODEL_INCLUDES)
DFL_MODEL_BIN      := $(BUILD_DIR)/model_check

# ============================================================================
# Targets
# ============================================================================

.PHONY: model model_check

model: $(DFL_MODEL_BIN)

$(DFL_MODEL_BIN): $(DFL_MODEL_SRCS) $(DFL_MODEL_HDRS) $(DFL_DV_DIR)/tb/model_check.cpp
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(DFL_MODEL_CXXFLAGS) -o $@ $(DFL_MODEL_SRCS) $(DFL_DV_DIR)/tb/model_check.cpp -lz

model_check: model
	$(DFL_MODEL_BIN)
