# ============================================================================
# Makefile : memory-encryption tree unit testbench
# ============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO      := $(abspath $(HERE)/../../../..)
RTL       := $(REPO)/rtl
DV        := $(REPO)/dv

BUILD_DIR ?= /tmp/ade_build/mec_unit_tree
BUILD_F   ?= $(RTL)/build_mec_$(1).f
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1

# The project build passes its simulator's Verilator-compatible front end
VERILATE  ?= $(or $(SIM_VERILATE),$(VERILATOR))

# ============================================================================
# Sources
# ============================================================================

TREE_RTL  ?= -F $(RTL)/mec/tree/tree.f -F $(RTL)/mec/tree/tree_chk.f

RTL_FILES  = -f $(call BUILD_F,$(1)) \
             -F $(RTL)/common/common.f \
             -F $(RTL)/common/macros/macros.f \
             -F $(RTL)/common/common_chk.f \
             -F $(RTL)/mec/base/base.f \
             $(TREE_RTL) \
             $(HERE)/tb_mec_tree.sv
BUILD_DEFS = $(shell sed -n 's/^+define+\(ADE_[A-Z_]*\)=\([0-9]*\).*/-D\1=\2/p' $(call BUILD_F,$(1)))

CPP_SRCS  := $(HERE)/tb_mec_tree.cpp
INCLUDES  := -I$(DV)/dfl/unit

VFLAGS    := --cc --exe --build -j $(JOBS) --assert --top-module tb_mec_tree \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style \
             -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

# ============================================================================
# Targets
# ============================================================================

.PHONY: test clean run-default run-min

test: run-default run-min

run-default run-min: run-%: $(BUILD_DIR)/%/Vtb_mec_tree
	$< +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 +known=$(REPO)/doc/known_issues.rst

$(BUILD_DIR)/%/Vtb_mec_tree: $(CPP_SRCS) $(HERE)/tb_mec_tree.sv $(wildcard $(RTL)/mec/tree/*.sv) \
                            $(RTL)/mec/base/ade_mec_pkg.sv $(call BUILD_F,%)
	mkdir -p $(BUILD_DIR)/$*
	$(VERILATE) $(VFLAGS) \
	  -CFLAGS "-O2 -std=c++17 $(INCLUDES) $(call BUILD_DEFS,$*)" -LDFLAGS -lcrypto \
	  --Mdir $(BUILD_DIR)/$* -o Vtb_mec_tree $(call RTL_FILES,$*) $(CPP_SRCS)

clean:
	rm -rf $(BUILD_DIR)
