# ============================================================================
# model.mk : memory-encryption reference model and its self-check
# ============================================================================

MEC_MODEL_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Rule targets expand when this file is read, so include it after BUILD_DIR is set
BUILD          ?= default
BUILD_DIR      ?= /tmp/ade_build/dv/mec/$(BUILD)
CXX            ?= g++

# Sources the harness links as well; the model needs no library
MEC_MODEL_SRCS     := $(MEC_MODEL_DIR)/ade_mec_model.cpp
MEC_MODEL_HDRS     := $(MEC_MODEL_DIR)/ade_mec_model.h
MEC_MODEL_INCLUDES := -I$(MEC_MODEL_DIR)

MEC_MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra $(MEC_MODEL_INCLUDES)
MEC_MODEL_BIN      := $(BUILD_DIR)/mec_model_check

# ============================================================================
# Targets
# ============================================================================

.PHONY: mec_model model_check

mec_model: $(MEC_MODEL_BIN)

# The self-check compares the model's XTS and MACs with OpenSSL
$(MEC_MODEL_BIN): $(MEC_MODEL_SRCS) $(MEC_MODEL_HDRS) $(MEC_MODEL_DIR)/model_check.cpp
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(MEC_MODEL_CXXFLAGS) -o $@ $(MEC_MODEL_SRCS) $(MEC_MODEL_DIR)/model_check.cpp -lcrypto

model_check: mec_model
	$(MEC_MODEL_BIN)
