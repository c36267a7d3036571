# ============================================================================
# Makefile : AES core unit testbench
# ============================================================================

BUILD_DIR ?= /tmp/ade_unit_aes
BUILDS    ?= default min
SEEDS     ?= 1 2 3
CYCLES    ?= 20000
VERILATOR ?= verilator

ROOT      := $(abspath ../../..)
RTL       ?= $(ROOT)/rtl
HERE      := $(abspath .)
TOP       := ade_aes_tb
UNIT      := ade_aes

SOURCES   := -F $(RTL)/common/common.f -F $(RTL)/common/macros/macros.f \
             -F $(RTL)/aes/aes.f -F $(RTL)/aes/aes_chk.f \
             $(RTL)/common/ade_latch_chk.sv \
             $(HERE)/ade_aes_tb.sv $(HERE)/tb_aes.cpp
DEPS      := $(wildcard $(RTL)/aes/*.sv $(RTL)/common/*.sv) $(HERE)/ade_aes_tb.sv \
             $(HERE)/tb_aes.cpp

VFLAGS    := --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style \
             --top-module $(TOP) -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto"

.PHONY: all test lint clean $(BUILDS:%=run-%)

all: test

test: $(BUILDS:%=run-%)

$(BUILDS:%=run-%): run-%: $(BUILD_DIR)/%/sim
	@set -e; for seed in $(SEEDS); do echo "build $*, seed $$seed"; $< $$seed $(CYCLES); done

$(BUILD_DIR)/%/sim: $(DEPS)
	@mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) $(VFLAGS) -f $(RTL)/build_$*.f -Mdir $(BUILD_DIR)/$* -o sim $(SOURCES)

lint:
	@for build in $(BUILDS); do \
	  $(VERILATOR) --lint-only -Wall --assert --top-module $(UNIT) $(RTL)/lint_waivers.vlt \
	    -f $(RTL)/build_$$build.f -F $(RTL)/common/common.f -F $(RTL)/common/macros/macros.f \
	    -F $(RTL)/common/common_chk.f -F $(RTL)/aes/aes.f -F $(RTL)/aes/aes_chk.f || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)
