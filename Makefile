# ============================================================================
# Makefile : lint, elaboration, tests and synthesis of Addison-CTE
# ============================================================================

# Three blocks share this repository and rtl/common: the record engine (cte),
# the DEFLATE engine (dfl) and the memory-encryption controller (mec). BLOCK
# picks one of them; the default runs all three.
BLOCK      ?= all
BLOCK_LIST := $(if $(filter all,$(BLOCK)),cte dfl mec,$(BLOCK))

# Coverage and layout do not take the memory-encryption controller yet
SIGNED_LIST := $(filter cte dfl,$(BLOCK_LIST))
BUILDS     := default min
BUILD_DIR  := build

cte_TOP      := ade_cte_top
cte_BUILD_F   = rtl/build_$(1).f
cte_DESIGN_F := rtl/ade_cte.f
cte_SIM_F    := rtl/ade_sim.f
cte_WAIVE    := rtl/lint_waivers.vlt
cte_UNITS    := ade_ctl ade_lz4c ade_pack ade_aes ade_ghash ade_obuf ade_lz4d

dfl_TOP      := ade_dfl_top
dfl_BUILD_F   = rtl/build_dfl_$(1).f
dfl_DESIGN_F := rtl/ade_dfl.f
dfl_SIM_F    := rtl/ade_dfl_sim.f
dfl_WAIVE    := rtl/dfl/lint_waivers.vlt
dfl_UNITS    := ade_dfl_ctl ade_dfl_match ade_dfl_blk ade_dfl_tree ade_dfl_enc ade_dfl_dec \
                ade_dfl_copy

mec_TOP      := ade_mec_top
mec_BUILD_F   = rtl/build_mec_$(1).f
mec_DESIGN_F := rtl/ade_mec.f
mec_SIM_F    := rtl/ade_mec_sim.f
mec_WAIVE    := rtl/mec/lint_waivers.vlt
mec_UNITS    := ade_mec_ctl ade_mec_host ade_mec_req ade_mec_xts ade_mec_mac ade_mec_tree \
                ade_mec_mem

SLANG_OPTS := rtl/lint_slang.f

include tools/tools.mk

export SIM SIM_VERILATE

.PHONY: all lint lint-verilator lint-slang elab test test-cte test-dfl test-mec synth mutants help \
        format format-check model

all: lint elab test

help:
	@echo "make format               format every RTL file in place"
	@echo "make format-check         fail if any RTL file differs from the formatter"
	@echo "make lint                 Verilator -Wall and slang on every build"
	@echo "make elab                 elaboration check for latches, loops and drivers"
	@echo "make test                 unit and top-level tests (dv/)"
	@echo "make synth [UNIT=name]    slow-corner synthesis at 480 MHz, worst slack per unit"
	@echo "make mutants              every row of the mutant table against its test"
	@echo "make equiv-rtl UNIT=name REF=rev   UNIT from the RTL of REF against the work tree"
	@echo "make model                Murphi models of the memory-encryption controller (not in CI)"
	@echo "BLOCK=cte, dfl or mec     limits lint, elab, test and synth to one block"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: lint-verilator lint-slang

# Every build of every block is checked before the target fails.
lint-verilator:
	@status=0; \
	for block in $(BLOCK_LIST); do \
	  for build in $(BUILDS); do \
	    echo "lint: Verilator, $$block build $$build"; \
	    $(MAKE) --no-print-directory -s lint-verilator-one LINT_BLOCK=$$block LINT_BUILD=$$build || \
	      status=1; \
	  done; \
	done; \
	exit $$status

lint-slang:
	@status=0; \
	for block in $(BLOCK_LIST); do \
	  for build in $(BUILDS); do \
	    echo "lint: slang, $$block build $$build"; \
	    $(MAKE) --no-print-directory -s lint-slang-one LINT_BLOCK=$$block LINT_BUILD=$$build || \
	      status=1; \
	  done; \
	done; \
	exit $$status

.PHONY: lint-verilator-one lint-slang-one elab-one

lint-verilator-one:
	verilator --lint-only -Wall --assert --top-module $($(LINT_BLOCK)_TOP) $($(LINT_BLOCK)_WAIVE) \
	  -f $(call $(LINT_BLOCK)_BUILD_F,$(LINT_BUILD)) -F $($(LINT_BLOCK)_SIM_F)

lint-slang-one:
	slang --quiet --top $($(LINT_BLOCK)_TOP) -f $(SLANG_OPTS) -f $(call $(LINT_BLOCK)_BUILD_F,$(LINT_BUILD)) \
	  -F $($(LINT_BLOCK)_SIM_F)

# ----------------------------------------------------------------------------
# Format
# ----------------------------------------------------------------------------

FORMAT_FLAGS := rtl/verible_format.flags
RTL_SOURCES   = $(shell find rtl -name '*.sv' | sort)

format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

format-check:
	@status=0; \
	for file in $(RTL_SOURCES); do \
	  verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$file > /dev/null 2>&1 || \
	    { echo "format: $$file differs"; status=1; }; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	@status=0; \
	for block in $(BLOCK_LIST); do \
	  for build in $(BUILDS); do \
	    echo "elab: $$block build $$build"; \
	    $(MAKE) --no-print-directory -s elab-one LINT_BLOCK=$$block LINT_BUILD=$$build || status=1; \
	  done; \
	done; \
	exit $$status

elab-one:
	$(call elab_cmd,$($(LINT_BLOCK)_TOP),$(call $(LINT_BLOCK)_BUILD_F,$(LINT_BUILD)),$($(LINT_BLOCK)_DESIGN_F))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Each block runs its top-level suite on the default and the minimum build,
# then its unit benches.
UNIT_BENCHES     := lz4c lz4d aes ghash
DFL_UNIT_BENCHES := tree dec

test: $(addprefix test-,$(BLOCK_LIST))

test-cte:
	@test -f dv/Makefile || { echo "test: dv/Makefile is missing"; exit 1; }
	$(MAKE) -C dv test
	$(MAKE) -C dv test-min
	@for bench in $(UNIT_BENCHES); do \
	  $(MAKE) -C dv/unit/$$bench test SEEDS=1 || exit 1; \
	done

test-dfl:
	@test -f dv/dfl/Makefile || { echo "test: dv/dfl/Makefile is missing"; exit 1; }
	$(MAKE) -C dv/dfl test
	$(MAKE) -C dv/dfl test-min
	@for bench in $(DFL_UNIT_BENCHES); do \
	  test -f dv/dfl/unit/$$bench/Makefile || { echo "test: dv/dfl/unit/$$bench is missing"; exit 1; }; \
	  $(MAKE) -C dv/dfl/unit/$$bench test || exit 1; \
	done

test-mec:
	@test -f dv/mec/Makefile || { echo "test: dv/mec/Makefile is missing"; exit 1; }
	$(MAKE) -C dv/mec test
	$(MAKE) -C dv/mec test-min
	@test -f dv/mec/unit/tree/Makefile || { echo "test: dv/mec/unit/tree is missing"; exit 1; }
	$(MAKE) -C dv/mec/unit/tree test

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# Each unit is synthesized alone from the default build, then the whole top,
# for every block of BLOCK. UNIT names one module of the chosen block.
# The target fails if a run fails or any worst slack is negative.
SYNTH_DIR  := $(BUILD_DIR)/synth
SYNTH_TOPS := $(if $(UNIT),$(UNIT),$(foreach block,$(BLOCK_LIST),$($(block)_UNITS) $($(block)_TOP)))

synth:
	@mkdir -p $(SYNTH_DIR)
	@status=0; \
	for top in $(SYNTH_TOPS); do \
	  rm -f $(SYNTH_DIR)/$$top.slack; \
	  echo "synth: $$top"; \
	  case $$top in ade_dfl_*) build_f=$(call dfl_BUILD_F,default); design_f=$(dfl_DESIGN_F);; \
	    ade_mec_*) build_f=$(call mec_BUILD_F,default); design_f=$(mec_DESIGN_F);; \
	    *) build_f=$(call cte_BUILD_F,default); design_f=$(cte_DESIGN_F);; esac; \
	  $(call synth_cmd,$$top,$$build_f,$$design_f,$(SYNTH_DIR)) || \
	    { echo "synth: $$top failed, see $(SYNTH_DIR)/$$top.log"; status=1; }; \
	done; \
	echo "top              estimate   netlist  (worst setup slack, ps)"; \
	for top in $(SYNTH_TOPS); do \
	  if [ -f $(SYNTH_DIR)/$$top.slack ]; then \
	    cat $(SYNTH_DIR)/$$top.slack; \
	    awk '$$2 < 0 { exit 1 }' $(SYNTH_DIR)/$$top.slack || status=1; \
	  else \
	    printf '%-14s %10s\n' $$top "no result"; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

# Every row must be killed by its test, or be proved equivalent or waived in
# the table. A row without a test, a build error, a timeout or any other
# survivor fails the target.
MUTANT_TABLE := scripts/mutants/table.csv
MUTANT_JOBS  ?= 2

mutants:
	@test -f $(MUTANT_TABLE) && [ "$$(wc -l < $(MUTANT_TABLE))" -gt 1 ] || \
	  { echo "mutants: $(MUTANT_TABLE) has no rows"; exit 1; }
	@tail -n +2 $(MUTANT_TABLE) | cut -d, -f1 | \
	  xargs -P $(MUTANT_JOBS) -n 1 scripts/mutants/run.sh

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------

# Every task of every formal/*/*.sby. FORMAL_DIR moves the run folders.
FORMAL_DIR ?= $(BUILD_DIR)/formal

.PHONY: formal

formal:
	formal/run.sh $(FORMAL_DIR)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# Each unit is synthesized and laid out alone from the min build, PNR_JOBS at
# a time, then the top netlist runs one test and a reset from X, for every
# block of BLOCK. The target fails if any run fails, or any slack of either
# corner (setup, hold, reset recovery and removal) is negative or missing.
# UNIT lays out one unit of either block and skips the top netlist checks.
PNR_DIR   ?= $(BUILD_DIR)/pnr
PNR_BUILD ?= min
PNR_JOBS  ?= 3

# Layout settings of each block
cte_PNR_DIR            = $(PNR_DIR)
cte_PNR_DEFAULT_DIR    = $(PNR_DEFAULT_DIR)
cte_PNR_DEFAULT_UNITS := ade_obuf ade_lz4c
cte_GATE_TEST         := seal_smoke
cte_GATE_SEED         := 12
cte_GATE_DV           := dv
cte_GATE_RESET_TB     := dv/gate/ade_gate_reset_tb.sv
cte_GATE_PACKAGE      := rtl/common/ade_pkg.sv

# The longest DEFLATE layouts start first, so that the short ones fill in
dfl_PNR_ORDER         := ade_dfl_enc ade_dfl_dec ade_dfl_tree ade_dfl_blk ade_dfl_match \
                         ade_dfl_copy ade_dfl_ctl
dfl_PNR_DIR            = $(PNR_DIR)/dfl
dfl_PNR_DEFAULT_DIR    = $(PNR_DEFAULT_DIR)/dfl
dfl_PNR_DEFAULT_UNITS := ade_dfl_match ade_dfl_blk ade_dfl_copy
dfl_GATE_TEST         := dfl_param_roundtrip
dfl_GATE_SEED         := 340
dfl_GATE_DV           := dv/dfl
dfl_GATE_RESET_TB     := dv/gate/ade_dfl_gate_reset_tb.sv
dfl_GATE_PACKAGE      := rtl/dfl/base/ade_dfl_pkg.sv

# The blocks that hold UNIT, or every block of BLOCK
pnr_blocks = $(strip $(if $(UNIT),$(foreach block,$(SIGNED_LIST),$(if $(filter $(UNIT),$($(block)_$(1))),$(block))),$(SIGNED_LIST)))

# Column titles of the unit summaries that tools/pnr.sh writes
PNR_HEADER = printf '%-13s %7s %9s %7s %8s %4s %8s %8s %8s %8s %8s %8s %8s %8s %8s %6s\n' \
  unit cells 'area um2' routed unrouted drc 'WC setup' 'WC hold' 'BC setup' 'BC hold' \
  'WC recov' 'WC remov' 'BC recov' 'BC remov' 'hold buf' equiv

.PHONY: pnr pnr-block

pnr:
	@test -n "$(call pnr_blocks,UNITS)" || { echo "pnr: no unit $(UNIT) in $(SIGNED_LIST) (layout not yet run for mec)"; exit 1; }
	@status=0; \
	for block in $(call pnr_blocks,UNITS); do \
	  echo "pnr: block $$block"; \
	  $(MAKE) --no-print-directory -s pnr-block PNR_BLOCK=$$block || status=1; \
	done; \
	exit $$status

PNR_BLOCK_DIR   = $($(PNR_BLOCK)_PNR_DIR)
PNR_BLOCK_UNITS = $(if $(UNIT),$(UNIT),$($(PNR_BLOCK)_UNITS))
PNR_BLOCK_ORDER = $(if $(UNIT),$(UNIT),$(or $($(PNR_BLOCK)_PNR_ORDER),$($(PNR_BLOCK)_UNITS)))
PNR_BLOCK_BUILD = $(call $(PNR_BLOCK)_BUILD_F,$(PNR_BUILD))
PNR_GATE_ARGS   = $(foreach item,TEST SEED DV RESET_TB PACKAGE,$($(PNR_BLOCK)_GATE_$(item)))

pnr-block:
	@mkdir -p $(PNR_BLOCK_DIR)
	@status=0; \
	printf '%s\n' $(PNR_BLOCK_ORDER) | xargs -P $(PNR_JOBS) -I @ \
	  sh -c '$(call pnr_cmd,@,$(PNR_BLOCK_BUILD),$($(PNR_BLOCK)_DESIGN_F),$(PNR_BLOCK_DIR))' || \
	  status=1; \
	$(PNR_HEADER); \
	for unit in $(PNR_BLOCK_UNITS); do \
	  cat $(PNR_BLOCK_DIR)/$$unit.summary 2>/dev/null || \
	    { printf '%-13s no result\n' $$unit; status=1; }; \
	done; \
	if [ -z "$(UNIT)" ]; then \
	  $(call pnr_gate_cmd,$($(PNR_BLOCK)_TOP),$(PNR_BLOCK_BUILD),$($(PNR_BLOCK)_DESIGN_F),$(PNR_BLOCK_DIR),$(PNR_GATE_ARGS)) || \
	    status=1; \
	  tail -n 2 $(PNR_BLOCK_DIR)/gate.log; \
	fi; \
	exit $$status

# The units with the largest memories at the default build, one at a time, to
# show that the full-size memories place, route and meet the clock: the open
# buffer and the compressor of the record engine, and the matcher, the block
# buffers and the copy engine of the DEFLATE engine. The pnr target does not
# call it. UNIT picks one of them.
PNR_DEFAULT_DIR ?= $(PNR_DIR)/default

.PHONY: pnr-default pnr-default-block

pnr-default:
	@test -n "$(call pnr_blocks,PNR_DEFAULT_UNITS)" || \
	  { echo "pnr-default: no unit $(UNIT) in $(SIGNED_LIST) (layout not yet run for mec)"; exit 1; }
	@status=0; \
	for block in $(call pnr_blocks,PNR_DEFAULT_UNITS); do \
	  echo "pnr-default: block $$block"; \
	  $(MAKE) --no-print-directory -s pnr-default-block PNR_BLOCK=$$block || status=1; \
	done; \
	exit $$status

PNR_DEFAULT_BLOCK_DIR   = $($(PNR_BLOCK)_PNR_DEFAULT_DIR)
PNR_DEFAULT_BLOCK_UNITS = $(if $(UNIT),$(UNIT),$($(PNR_BLOCK)_PNR_DEFAULT_UNITS))

pnr-default-block:
	@mkdir -p $(PNR_DEFAULT_BLOCK_DIR)
	@status=0; \
	for unit in $(PNR_DEFAULT_BLOCK_UNITS); do \
	  echo "pnr-default: $$unit"; \
	  rm -f $(PNR_DEFAULT_BLOCK_DIR)/$$unit.summary; \
	  $(call pnr_cmd,$$unit,$(call $(PNR_BLOCK)_BUILD_F,default),$($(PNR_BLOCK)_DESIGN_F),$(PNR_DEFAULT_BLOCK_DIR)) || \
	    status=1; \
	done; \
	$(PNR_HEADER); \
	for unit in $(PNR_DEFAULT_BLOCK_UNITS); do \
	  cat $(PNR_DEFAULT_BLOCK_DIR)/$$unit.summary 2>/dev/null || \
	    { printf '%-13s no result\n' $$unit; status=1; }; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Equivalence across revisions
# ----------------------------------------------------------------------------

# UNIT is synthesized from the RTL of git revision REF and checked against the
# RTL of the work tree, at EQUIV_BUILD (min or default). The target fails
# unless the equivalence check proves the two equal.
EQUIV_DIR   ?= $(BUILD_DIR)/equiv
EQUIV_BUILD ?= min

.PHONY: equiv-rtl

equiv-rtl:
	@test -n "$(UNIT)" && test -n "$(REF)" || \
	  { echo "equiv-rtl: give UNIT=name and REF=revision"; exit 1; }
	@mkdir -p $(EQUIV_DIR)/$(EQUIV_BUILD)
	@case $(UNIT) in ade_dfl_*) block=dfl;; *) block=cte;; esac; \
	  if [ $$block = dfl ]; then build_f=$(call dfl_BUILD_F,$(EQUIV_BUILD)); design_f=$(dfl_DESIGN_F); \
	  else build_f=$(call cte_BUILD_F,$(EQUIV_BUILD)); design_f=$(cte_DESIGN_F); fi; \
	  $(call equiv_rtl_cmd,$(UNIT),$(REF),$$build_f,$$design_f,$(EQUIV_DIR)/$(EQUIV_BUILD))

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

.PHONY: coverage

coverage:
	@test -n "$(SIGNED_LIST)" || { echo "coverage: not yet run for $(BLOCK_LIST)"; exit 1; }
	$(MAKE) -C dv/coverage COV_BLOCKS="$(SIGNED_LIST)"

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------

# Each Murphi model of model/ is translated by rumur, compiled and checked,
# with five minutes per model. An error, a deadlock, a failed liveness check
# or a time-out fails the target. MODEL_DIR must lie outside the repository.
MODEL_DIR     ?= /tmp/ade_build/model
MODELS        := mec_ctr mec_msg
MODEL_TIMEOUT := 300

.PHONY: model

model:
	@mkdir -p $(MODEL_DIR)
	@status=0; \
	for name in $(MODELS); do \
	  echo "model: $$name"; \
	  rm -f $(MODEL_DIR)/$$name.summary; \
	  rumur --quiet --output $(MODEL_DIR)/$$name.c model/$$name.m && \
	  cc -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread || \
	    { echo "model: $$name does not build"; status=1; continue; }; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  explored=$$(sed -n -E 's/^[[:space:]]*([0-9]+ states, [0-9]+ rules fired).*/\1/p' \
	    $(MODEL_DIR)/$$name.log | tail -n 1); \
	  if [ $$rc -eq 124 ]; then \
	    echo "model: $$name timed out after $(MODEL_TIMEOUT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$$name.log; then \
	    echo "model: $$name failed, see $(MODEL_DIR)/$$name.log"; status=1; \
	  else \
	    printf '%-8s %s, %s s\n' $$name "$$explored" $$seconds | \
	      tee $(MODEL_DIR)/$$name.summary; \
	  fi; \
	done; \
	exit $$status
