# ============================================================================
# Makefile : compressor unit bench, default and minimum builds
# ============================================================================

ROOT      := $(abspath ../../..)
RTL       := $(ROOT)/rtl
BENCH     := $(abspath .)
BUILD_DIR ?= /tmp/ade_lz4c_unit
SEED      ?= 1
GROUP     ?=
JOBS      ?= 4
VERILATOR ?= verilator

# The top Makefile names the team simulator in SIM_VERILATE; alone, Verilator builds the bench.
SIMULATOR ?= $(or $(SIM_VERILATE),$(VERILATOR))

BUILDS          := default min
DEFINES_default :=
DEFINES_min     := +define+ADE_NUM_CTX=4 +define+ADE_MAX_REC_BYTES=1024 +define+ADE_HASH_LOG=10

SOURCES := $(wildcard $(RTL)/common/*.sv $(RTL)/common/macros/*.sv $(RTL)/lz4c/*.sv) \
           $(BENCH)/tb_lz4c.sv $(BENCH)/tb_lz4c.cpp $(BENCH)/lz4c_model.cpp $(BENCH)/lz4c_model.h

VFLAGS := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique --top-module tb_lz4c \
          -CFLAGS "-O2 -std=c++17" -LDFLAGS "-llz4" \
          -F $(RTL)/common/common.f -F $(RTL)/common/macros/macros.f -F $(RTL)/lz4c/lz4c.f \
          -F $(RTL)/common/common_chk.f -F $(RTL)/lz4c/lz4c_chk.f \
          $(BENCH)/tb_lz4c.sv $(BENCH)/tb_lz4c.cpp $(BENCH)/lz4c_model.cpp

.PHONY: test build

test: build
	@status=0; \
	for build in $(BUILDS); do \
	  echo "lz4c unit bench, build $$build, seed $(SEED)"; \
	  $(BUILD_DIR)/$$build/Vtb_lz4c +seed=$(SEED) $(if $(GROUP),+group=$(GROUP)) \
	    +verilator+rand+reset+2 || status=1; \
	done; \
	exit $$status

build: $(BUILDS:%=$(BUILD_DIR)/%/Vtb_lz4c)

$(BUILD_DIR)/%/Vtb_lz4c: $(SOURCES)
	@mkdir -p $(BUILD_DIR)/$*
	@echo "build $* in $(BUILD_DIR)/$*"
	@$(SIMULATOR) $(VFLAGS) $(DEFINES_$*) -Mdir $(BUILD_DIR)/$* -o Vtb_lz4c \
	  > $(BUILD_DIR)/$*/build.log 2>&1 || (tail -40 $(BUILD_DIR)/$*/build.log; exit 1)
