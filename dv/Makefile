# ============================================================================
# Makefile : top-level testbench build and test runs
# ============================================================================

DV_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR  := $(abspath $(DV_DIR)/..)

BUILD     ?= default
BUILD_DIR ?= /tmp/ade_build/dv/$(BUILD)
JOBS      ?= 2
GROUP     ?= short

-include $(REPO_DIR)/tools/tools.mk

# Plain Verilator when the tool include names no simulator build command
SIM_VERILATE ?= verilator
CXX          ?= g++

# ============================================================================
# Sources
# ============================================================================

# The key probe reads the design's storage by name, so a netlist build drops it
PROBE_FILES := $(DV_DIR)/tb/ade_key_probe.sv
RTL_FILES   := -F $(REPO_DIR)/rtl/ade_sim.f -F $(REPO_DIR)/rtl/build_$(BUILD).f $(PROBE_FILES)
BUILD_DEFS  := $(shell sed -n 's/^+define+\(ADE_[A-Z_]*\)=\([0-9]*\).*/-D\1=\2/p' \
                 $(REPO_DIR)/rtl/build_$(BUILD).f)

MODEL_SRCS  := $(DV_DIR)/model/ade_crypto.cpp \
               $(DV_DIR)/model/ade_lz4.cpp \
               $(DV_DIR)/model/ade_model.cpp \
               $(DV_DIR)/tests/cases/corpus.cpp
CHECK_SRCS  := $(DV_DIR)/tb/tb_check.cpp
TB_SRCS     := $(DV_DIR)/tb/tb_main.cpp \
               $(DV_DIR)/tb/tb_env.cpp \
               $(DV_DIR)/tb/tb_data.cpp \
               $(DV_DIR)/tb/tb_tests.cpp \
               $(DV_DIR)/tb/tb_tests_ctl.cpp \
               $(DV_DIR)/tb/tb_tests_perf.cpp \
               $(DV_DIR)/tb/tb_tests_param.cpp \
               $(DV_DIR)/tb/tb_tests_edge.cpp \
               $(DV_DIR)/tb/tb_tests_sys.cpp \
               $(DV_DIR)/tb/tb_tests_zeroize.cpp \
               $(DV_DIR)/tb/tb_tests_sweep.cpp \
               $(DV_DIR)/tb/tb_tests_invariant.cpp \
               $(DV_DIR)/tb/tb_tests_regs.cpp \
               $(DV_DIR)/tb/tb_probe.cpp
INCLUDES    := -I$(DV_DIR)/model -I$(DV_DIR)/tb -I$(DV_DIR)/tests/cases -I$(DV_DIR)/common

CXXFLAGS_TB := -O2 -std=c++17 $(INCLUDES) $(BUILD_DEFS)
LIBS        := -llz4 -lcrypto

TB_BIN      := $(BUILD_DIR)/obj/Vade_cte_top
MODEL_BIN   := $(BUILD_DIR)/model_check

VERILATE_FLAGS := --cc --exe --build -j $(JOBS) \
                  --top-module ade_cte_top \
                  --assert \
                  --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style \
                  -CFLAGS "$(CXXFLAGS_TB)" \
                  -LDFLAGS "$(LIBS)" \
                  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
                  -Mdir $(BUILD_DIR)/obj

RUN_TESTS   := python3 $(DV_DIR)/run_tests.py \
                 --tb $(TB_BIN) --model-check $(MODEL_BIN) \
                 --list $(DV_DIR)/tests/test_list.txt \
                 --known $(REPO_DIR)/doc/known_issues.rst \
                 --jobs $(JOBS)

# ============================================================================
# Targets
# ============================================================================

.PHONY: all tb model test test-long test-min test-model clean

all: tb model

tb:
	@mkdir -p $(BUILD_DIR)
	$(SIM_VERILATE) $(VERILATE_FLAGS) $(RTL_FILES) $(TB_SRCS) $(MODEL_SRCS) $(CHECK_SRCS)

model: $(MODEL_BIN)

$(MODEL_BIN): $(MODEL_SRCS) $(CHECK_SRCS) $(DV_DIR)/tb/model_check.cpp $(wildcard $(DV_DIR)/model/*.h)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS_TB) -o $@ $(MODEL_SRCS) $(CHECK_SRCS) $(DV_DIR)/tb/model_check.cpp $(LIBS)

test-model: model
	$(RUN_TESTS) --group model

test: tb model
	$(RUN_TESTS) --group $(GROUP)

test-long: tb model
	$(RUN_TESTS) --group long

# The smallest build runs the tests that follow the build parameters
test-min:
	$(MAKE) -f $(DV_DIR)/Makefile BUILD=min test GROUP=param

clean:
	rm -rf $(BUILD_DIR)
