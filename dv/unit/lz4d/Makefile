# ============================================================================
# Makefile : decompressor unit testbench
# ============================================================================

BUILD_DIR ?= /tmp/ade_lz4d_unit
VERILATOR ?= verilator

# The project build passes its simulator's Verilator-compatible front end
VERILATE  ?= $(or $(SIM_VERILATE),$(VERILATOR))
SEED      ?= 1
RTL       := $(abspath ../../../rtl)
HERE      := $(abspath .)

SOURCES   := $(RTL)/common/ade_pkg.sv \
             $(RTL)/common/ade_ram_1r1w.sv \
             $(wildcard $(RTL)/common/macros/fakeregfile_*.sv) \
             -F $(RTL)/lz4d/lz4d.f \
             -F $(RTL)/lz4d/lz4d_chk.f \
             $(HERE)/tb_lz4d.sv

# Default build and the smallest record size
CONFIGS   := 16384 1024

VFLAGS    := --cc --exe --build -j 0 --assert --top-module tb_lz4d \
             -Wno-fatal -Wno-lint -Wno-style

.PHONY: test lint clean $(CONFIGS:%=run-%)

test: $(CONFIGS:%=run-%)

$(CONFIGS:%=run-%): run-%: $(BUILD_DIR)/max%/Vtb_lz4d
	$< +seed=$(SEED)

$(BUILD_DIR)/max%/Vtb_lz4d: $(HERE)/tb_lz4d.cpp $(HERE)/tb_lz4d.sv $(wildcard $(RTL)/lz4d/*.sv)
	mkdir -p $(BUILD_DIR)/max$*
	$(VERILATE) $(VFLAGS) +define+ADE_MAX_REC_BYTES=$* \
	  -CFLAGS "-O2 -std=c++17 -DMAX_REC_BYTES=$*" -LDFLAGS -llz4 \
	  --Mdir $(BUILD_DIR)/max$* -o Vtb_lz4d $(SOURCES) $(HERE)/tb_lz4d.cpp

lint:
	$(VERILATOR) --lint-only -Wall --assert --top-module ade_lz4d $(RTL)/lint_waivers.vlt \
	  $(RTL)/common/ade_pkg.sv $(RTL)/common/ade_ram_1r1w.sv \
	  $(wildcard $(RTL)/common/macros/fakeregfile_*.sv) \
	  -F $(RTL)/lz4d/lz4d.f -F $(RTL)/lz4d/lz4d_chk.f

clean:
	rm -rf $(BUILD_DIR)
