# ============================================================================
# Makefile : DEFLATE engine testbench build and test runs
# ============================================================================

DFL_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DV_DIR    := $(abspath $(DFL_DIR)/..)
REPO_DIR  := $(abspath $(DV_DIR)/..)

BUILD     ?= default
BUILD_DIR ?= /tmp/ade_build/dv/dfl/$(BUILD)
JOBS      ?= 2
GROUP     ?= short

-include $(REPO_DIR)/tools/tools.mk

# Plain Verilator when the tool include names no simulator build command
SIM_VERILATE ?= verilator
CXX          ?= g++

# ============================================================================
# Sources
# ============================================================================

RTL_FILES   := -F $(REPO_DIR)/rtl/ade_dfl_sim.f -F $(REPO_DIR)/rtl/build_dfl_$(BUILD).f
BUILD_DEFS  := $(shell sed -n 's/^+define+\(ADE_[A-Z_]*\)=\([0-9]*\).*/-D\1=\2/p' \
                 $(REPO_DIR)/rtl/build_dfl_$(BUILD).f)

INCLUDES    := -I$(DFL_DIR)/model -I$(DFL_DIR)/tb -I$(DV_DIR)/tests/cases -I$(DV_DIR)/common
CXXFLAGS_TB := -O2 -std=c++17 $(INCLUDES) $(BUILD_DEFS)
LIBS        := -lz

# Model sources and the model and model_check targets
.DEFAULT_GOAL := all
include $(DFL_DIR)/model/model.mk
MODEL_BIN   := $(DFL_MODEL_BIN)

TB_SRCS     := $(DFL_DIR)/tb/tb_main.cpp \
               $(DFL_DIR)/tb/tb_env.cpp \
               $(DFL_DIR)/tb/tb_data.cpp \
               $(DFL_DIR)/tb/tb_tests_cmp.cpp \
               $(DFL_DIR)/tb/tb_tests_ctl.cpp \
               $(DFL_DIR)/tb/tb_tests_reset.cpp \
               $(DFL_DIR)/tb/tb_tests_perf.cpp \
               $(DFL_DIR)/tb/tb_tests_regs.cpp \
               $(wildcard $(DFL_DIR)/tb/tb_tests_dec.cpp) \
               $(wildcard $(DV_DIR)/tests/cases/dfl_streams.cpp)

TB_BIN      := $(BUILD_DIR)/obj/Vade_dfl_top

VERILATE_FLAGS := --cc --exe --build -j $(JOBS) \
                  --top-module ade_dfl_top \
                  --assert \
                  --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style \
                  -CFLAGS "$(CXXFLAGS_TB)" \
                  -LDFLAGS "$(LIBS)" \
                  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
                  -Mdir $(BUILD_DIR)/obj

RUN_TESTS   := python3 $(DV_DIR)/run_tests.py \
                 --tb $(TB_BIN) --model-check $(MODEL_BIN) \
                 --list $(DFL_DIR)/tests/test_list.txt \
                 --known $(REPO_DIR)/doc/known_issues.rst \
                 --log-dir $(BUILD_DIR)/logs \
                 --jobs $(JOBS)

# ============================================================================
# Targets
# ============================================================================

.PHONY: all tb test test-long test-min clean

all: tb model

tb:
	@mkdir -p $(BUILD_DIR)
	$(SIM_VERILATE) $(VERILATE_FLAGS) $(RTL_FILES) $(TB_SRCS) $(DFL_MODEL_SRCS)

test: tb model
	$(RUN_TESTS) --group $(GROUP)

# The longest jobs run for many minutes each
test-long: tb model
	$(RUN_TESTS) --group long --timeout 5400

# The smallest build runs the tests that follow the build parameters
test-min:
	$(MAKE) -f $(DFL_DIR)/Makefile BUILD=min test GROUP=param

clean:
	rm -rf $(BUILD_DIR)
