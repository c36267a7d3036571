# ============================================================================
# Makefile : line, branch and cover point coverage
# ============================================================================

COV_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR ?= /tmp/ade_build/coverage

# Sources, seeds and test runner of the top testbench
include $(COV_DIR)/../Makefile

.DEFAULT_GOAL := coverage

# Plain Verilator, because the project simulator counts no line or branch coverage
COV_VERILATOR  ?= verilator
MIN_LINE       ?= 90
MIN_BRANCH     ?= 90
UNIT_BENCHES   ?= aes ghash lz4c lz4d
UNIT_SEEDS     ?= 1 2
REQUIRE_COVERS ?= 1

UNIT_DIR  := $(DV_DIR)/unit
DATA_DIR  := $(BUILD_DIR)/data
LOG_DIR   := $(BUILD_DIR)/logs
MERGED    := $(BUILD_DIR)/merged.dat

# The coverage setup is split into small functions, because as one function
# it took gcc about seven minutes to compile, even at -O0.
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 500

COV_TOP_SRCS := $(COV_DIR)/ade_cov_dump.sv $(COV_DIR)/ade_cte_cover.sv \
                $(COV_DIR)/ade_lz4d_cover.sv $(COV_DIR)/ade_cov_bind_top.sv \
                $(COV_DIR)/ade_cov_dump.cpp

.PHONY: coverage cov-tb cov-run cov-units cov-merge cov-report

coverage:
	@rm -rf $(DATA_DIR) $(LOG_DIR)
	@mkdir -p $(DATA_DIR) $(LOG_DIR)
	$(MAKE) -f $(COV_DIR)/Makefile cov-tb model
	$(MAKE) -f $(COV_DIR)/Makefile cov-run
	$(MAKE) -f $(COV_DIR)/Makefile cov-units
	$(MAKE) -f $(COV_DIR)/Makefile cov-merge
	$(MAKE) -f $(COV_DIR)/Makefile cov-report

# ============================================================================
# Top testbench
# ============================================================================

cov-tb:
	@mkdir -p $(BUILD_DIR)
	$(COV_VERILATOR) $(COV_FLAGS) $(VERILATE_FLAGS) $(RTL_FILES) $(COV_TOP_SRCS) \
	  $(TB_SRCS) $(MODEL_SRCS) $(CHECK_SRCS) > $(BUILD_DIR)/tb_build.log 2>&1 || \
	  { tail -30 $(BUILD_DIR)/tb_build.log; exit 1; }

# A failing test still counts its coverage. The test target judges it.
cov-run:
	@mkdir -p $(DATA_DIR) $(LOG_DIR)
	ADE_COV_DIR=$(DATA_DIR) $(RUN_TESTS) --group $(GROUP) --log-dir $(LOG_DIR) \
	  | tee $(BUILD_DIR)/tests.txt || true

# ============================================================================
# Unit benches
# ============================================================================

# Each bench is built by its own Makefile from the default build only.
UNIT_VERILATOR := $(COV_VERILATOR) $(COV_FLAGS)

cov-units: $(UNIT_BENCHES:%=cov-unit-%)

cov-unit-aes cov-unit-ghash: cov-unit-%:
	@mkdir -p $(DATA_DIR) $(BUILD_DIR)/unit/$*
	$(MAKE) -C $(UNIT_DIR)/$* BUILD_DIR=$(BUILD_DIR)/unit/$* \
	  VERILATOR="$(UNIT_VERILATOR)" $(BUILD_DIR)/unit/$*/default/sim \
	  > $(BUILD_DIR)/unit/$*/build.log 2>&1 || { tail -30 $(BUILD_DIR)/unit/$*/build.log; exit 1; }
	@for seed in $(UNIT_SEEDS); do \
	  COVERAGE_FILE=$(DATA_DIR)/unit_$*_$$seed.dat \
	    $(BUILD_DIR)/unit/$*/default/sim $$seed | tail -1; \
	done

# This bench writes coverage_GROUP.dat into its working folder.
cov-unit-lz4c:
	@mkdir -p $(DATA_DIR)/lz4c $(BUILD_DIR)/unit/lz4c
	$(MAKE) -C $(UNIT_DIR)/lz4c BUILD_DIR=$(BUILD_DIR)/unit/lz4c BUILDS=default \
	  JOBS=$(JOBS) SIMULATOR="$(UNIT_VERILATOR)" build
	@for seed in $(UNIT_SEEDS); do \
	  mkdir -p $(DATA_DIR)/lz4c/$$seed; \
	  (cd $(DATA_DIR)/lz4c/$$seed && \
	   $(BUILD_DIR)/unit/lz4c/default/Vtb_lz4c +seed=$$seed +verilator+rand+reset+2 | tail -1); \
	done

# This bench writes nothing itself, so it gets the same final-block writer.
cov-unit-lz4d:
	@mkdir -p $(DATA_DIR) $(BUILD_DIR)/unit/lz4d
	$(MAKE) -C $(UNIT_DIR)/lz4d BUILD_DIR=$(BUILD_DIR)/unit/lz4d \
	  VERILATE="$(UNIT_VERILATOR) $(COV_DIR)/ade_cov_dump.sv $(COV_DIR)/ade_cov_bind_lz4d.sv $(COV_DIR)/ade_cov_dump.cpp" \
	  $(BUILD_DIR)/unit/lz4d/max16384/Vtb_lz4d \
	  > $(BUILD_DIR)/unit/lz4d/build.log 2>&1 || { tail -30 $(BUILD_DIR)/unit/lz4d/build.log; exit 1; }
	@for seed in $(UNIT_SEEDS); do \
	  ADE_COV_DIR=$(DATA_DIR) $(BUILD_DIR)/unit/lz4d/max16384/Vtb_lz4d +test=unit_lz4d +seed=$$seed | tail -1; \
	done

# ============================================================================
# Merge and report
# ============================================================================

cov-merge:
	verilator_coverage --write $(MERGED) $$(find $(DATA_DIR) -name '*.dat' | sort)
	verilator_coverage --write-info $(BUILD_DIR)/merged.info $(MERGED)
	rm -rf $(BUILD_DIR)/annotated
	verilator_coverage --annotate $(BUILD_DIR)/annotated $(MERGED) > /dev/null

cov-report:
	python3 $(COV_DIR)/report.py --root $(REPO_DIR) --info $(BUILD_DIR)/merged.info \
	  --data $(MERGED) --tests $(DATA_DIR) --exclude $(COV_DIR)/exclusions.txt \
	  --min-line $(MIN_LINE) --min-branch $(MIN_BRANCH) --out $(BUILD_DIR)/report.txt \
	  $(if $(filter 1,$(REQUIRE_COVERS)),--require-covers)
