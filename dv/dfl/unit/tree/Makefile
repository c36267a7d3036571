# ============================================================================
# Makefile : DEFLATE tree builder unit testbench
# ============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO      := $(abspath $(HERE)/../../../..)
RTL       := $(REPO)/rtl
DV        := $(REPO)/dv

BUILD_DIR ?= /tmp/ade_build/dfl_unit_tree
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1

# The project build passes its simulator's Verilator-compatible front end
VERILATE  ?= $(or $(SIM_VERILATE),$(VERILATOR))

# ============================================================================
# Sources
# ============================================================================

RTL_FILES  = -f $(RTL)/build_dfl_$(1).f \
             -F $(RTL)/common/common.f \
             -F $(RTL)/common/macros/macros.f \
             -F $(RTL)/common/common_chk.f \
             -F $(RTL)/dfl/base/base.f \
             -F $(RTL)/dfl/tree/tree.f \
             -F $(RTL)/dfl/tree/tree_chk.f \
             $(HERE)/tb_dfl_tree.sv
BUILD_DEFS = $(shell sed -n 's/^+define+\(ADE_[A-Z_]*\)=\([0-9]*\).*/-D\1=\2/p' \
               $(RTL)/build_dfl_$(1).f)

CPP_SRCS  := $(HERE)/tb_dfl_tree.cpp \
             $(wildcard $(DV)/dfl/model/*.cpp)
INCLUDES  := -I$(DV)/dfl/model -I$(HERE)/..

VFLAGS    := --cc --exe --build -j $(JOBS) --assert --top-module tb_dfl_tree \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style \
             -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

# ============================================================================
# Targets
# ============================================================================

.PHONY: test clean run-default run-min limit-bound

test: run-default run-min limit-bound

run-default run-min: run-%: $(BUILD_DIR)/%/Vtb_dfl_tree
	$< +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 +known=$(REPO)/doc/known_issues.rst

$(BUILD_DIR)/%/Vtb_dfl_tree: $(CPP_SRCS) $(HERE)/tb_dfl_tree.sv $(wildcard $(RTL)/dfl/tree/*.sv) \
                            $(RTL)/dfl/base/ade_dfl_pkg.sv $(RTL)/build_dfl_%.f
	mkdir -p $(BUILD_DIR)/$*
	$(VERILATE) $(VFLAGS) \
	  -CFLAGS "-O2 -std=c++17 $(INCLUDES) $(call BUILD_DEFS,$*)" -LDFLAGS -lz \
	  --Mdir $(BUILD_DIR)/$* -o Vtb_dfl_tree $(call RTL_FILES,$*) $(CPP_SRCS)

# Length-limit cycles over every depth profile of the code-length alphabet,
# and the overflow bounds of the larger alphabets
limit-bound:
	python3 $(HERE)/limit_bound.py

clean:
	rm -rf $(BUILD_DIR)
