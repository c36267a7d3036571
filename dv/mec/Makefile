# ============================================================================
# Makefile : memory-encryption controller testbench build and test runs
# ============================================================================

MEC_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DV_DIR    := $(abspath $(MEC_DIR)/..)
REPO_DIR  := $(abspath $(DV_DIR)/..)

BUILD     ?= default
BUILD_DIR ?= /tmp/ade_build/dv/mec/$(BUILD)
JOBS      ?= 2
GROUP     ?= short

-include $(REPO_DIR)/tools/tools.mk

# Plain Verilator when the tool include names no simulator build command
SIM_VERILATE ?= verilator
CXX          ?= g++

# ============================================================================
# Sources
# ============================================================================

SIM_F       ?= $(REPO_DIR)/rtl/ade_mec_sim.f
BUILD_F     ?= $(REPO_DIR)/rtl/build_mec_$(BUILD).f
RTL_FILES   := -F $(SIM_F) -F $(BUILD_F)
BUILD_DEFS  := $(shell sed -n 's/^+define+\(ADE_[A-Z_]*\)=\([0-9]*\).*/-D\1=\2/p' $(BUILD_F) 2>/dev/null)

# Model sources and the model_check target
.DEFAULT_GOAL := all
MODEL_DIR   ?= $(MEC_DIR)/model
include $(MODEL_DIR)/model.mk
MODEL_BIN   ?= $(MEC_MODEL_BIN)

INCLUDES    := -I$(MEC_DIR)/tb $(MEC_MODEL_INCLUDES) -I$(DV_DIR)/common
CXXFLAGS_TB := -O2 -std=c++17 $(INCLUDES) $(BUILD_DEFS)
LIBS        := -lcrypto

TB_SRCS     := $(wildcard $(MEC_DIR)/tb/tb_*.cpp)
TB_BIN      := $(BUILD_DIR)/obj/Vade_mec_top

VERILATE_FLAGS := --cc --exe --build -j $(JOBS) \
                  --top-module ade_mec_top \
                  --assert \
                  --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style \
                  -CFLAGS "$(CXXFLAGS_TB)" \
                  -LDFLAGS "$(LIBS)" \
                  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
                  -Mdir $(BUILD_DIR)/obj

RUN_TESTS   := python3 $(DV_DIR)/run_tests.py \
                 --tb $(TB_BIN) --model-check $(MODEL_BIN) \
                 --list $(MEC_DIR)/tests/test_list.txt \
                 --known $(REPO_DIR)/doc/known_issues.rst \
                 --log-dir $(BUILD_DIR)/logs \
                 --jobs $(JOBS)

# ============================================================================
# Targets
# ============================================================================

.PHONY: all tb model test test-long test-min clean

all: tb model

model: $(MEC_MODEL_BIN)

tb:
	@mkdir -p $(BUILD_DIR)
	@test -f $(SIM_F) || { echo "tb: $(SIM_F) is missing"; exit 1; }
	$(SIM_VERILATE) $(VERILATE_FLAGS) $(RTL_FILES) $(TB_SRCS) $(MEC_MODEL_SRCS)

test: tb model
	$(RUN_TESTS) --group $(GROUP)

# Thrash, random-read and full-region runs of many minutes each
test-long: tb model
	$(RUN_TESTS) --group long --timeout 5400

# The smallest build runs the tests that follow the build parameters
test-min:
	$(MAKE) -f $(MEC_DIR)/Makefile BUILD=min test GROUP=param

clean:
	rm -rf $(BUILD_DIR)
