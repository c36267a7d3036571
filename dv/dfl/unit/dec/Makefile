# ============================================================================
# Makefile : DEFLATE decoder unit testbench
# ============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO      := $(abspath $(HERE)/../../../..)
RTL       := $(REPO)/rtl
DV        := $(REPO)/dv

BUILD_DIR ?= /tmp/ade_build/dfl_unit_dec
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
             -F $(RTL)/dfl/dec/dec.f \
             -F $(RTL)/dfl/dec/dec_chk.f \
             $(HERE)/tb_dfl_dec.sv
BUILD_DEFS = $(shell sed -n 's/^+define+\(ADE_[A-Z_]*\)=\([0-9]*\).*/-D\1=\2/p' \
               $(RTL)/build_dfl_$(1).f)

CPP_SRCS  := $(HERE)/tb_dfl_dec.cpp \
             $(wildcard $(DV)/dfl/model/*.cpp) \
             $(DV)/tests/cases/dfl_streams.cpp \
             $(DV)/tests/cases/dfl_corpus.cpp
INCLUDES  := -I$(DV)/dfl/model -I$(DV)/tests/cases -I$(HERE)/..

VFLAGS    := --cc --exe --build -j $(JOBS) --assert --top-module tb_dfl_dec \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style \
             -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

# ============================================================================
# Targets
# ============================================================================

.PHONY: test test-min test-long clean run-default run-min

test: run-default

# Every truncation size, every flip and the larger zlib inputs, kept out of CI
# for its run time
test-long: $(BUILD_DIR)/default/Vtb_dfl_dec
	$< +seed=$(SEED) +long=1 +verilator+seed+$(SEED) +verilator+rand+reset+2 +known=$(REPO)/doc/known_issues.rst

# The smallest build checks a window of 4,096 bytes
test-min: run-min

run-default run-min: run-%: $(BUILD_DIR)/%/Vtb_dfl_dec
	$< +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 +known=$(REPO)/doc/known_issues.rst

$(BUILD_DIR)/%/Vtb_dfl_dec: $(CPP_SRCS) $(HERE)/tb_dfl_dec.sv $(wildcard $(RTL)/dfl/dec/*.sv) \
                            $(RTL)/dfl/base/ade_dfl_pkg.sv $(RTL)/build_dfl_%.f
	mkdir -p $(BUILD_DIR)/$*
	$(VERILATE) $(VFLAGS) \
	  -CFLAGS "-O2 -std=c++17 $(INCLUDES) $(call BUILD_DEFS,$*)" -LDFLAGS -lz \
	  --Mdir $(BUILD_DIR)/$* -o Vtb_dfl_dec $(call RTL_FILES,$*) $(CPP_SRCS)

clean:
	rm -rf $(BUILD_DIR)
