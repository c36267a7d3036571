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

.PHONY: coverage coverage-cte coverage-dfl cov-tb cov-run cov-units cov-merge cov-report

# Both blocks are measured before the target fails
COV_BLOCKS ?= cte dfl

coverage:
	@status=0; \
	for block in $(COV_BLOCKS); do \
	  $(MAKE) -f $(COV_DIR)/Makefile coverage-$$block || status=1; \
	done; \
	exit $$status

coverage-cte:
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

# ============================================================================
# DEFLATE engine
# ============================================================================

# Each build runs its own test group, and the unit benches run on the default
# build. The builds and benches are compiled and run side by side when JOBS
# allows, each with JOBS jobs of its own.
DFL_BUILDS       ?= default min
DFL_UNIT_BENCHES ?= tree dec
DFL_PARALLEL     ?= $(if $(filter 1 2 3,$(JOBS)),1,4)

# The compress job of 2^24 - 1 bytes is the only test that reaches
# df05_output_past_24_bits, and it takes about ten minutes of processor time
# under coverage, so it runs with the long group only when DFL_LONG is 1.
DFL_LONG          ?= 0
comma             := ,
DFL_GROUP_default := short$(if $(filter 1,$(DFL_LONG)),$(comma)long)
DFL_GROUP_min     := param
DFL_TIMEOUT       := $(if $(filter 1,$(DFL_LONG)),5400,900)
DFL_NOT_RUN       := $(if $(filter 1,$(DFL_LONG)),,--not-run df05_output_past_24_bits)

DFL_BUILD_DIR := $(BUILD_DIR)/dfl
DFL_DATA_DIR  := $(DFL_BUILD_DIR)/data
DFL_EXCLUDE   := --exclude $(COV_DIR)/exclusions.txt --exclude $(COV_DIR)/dfl/exclusions.txt

DFL_MAKE = $(MAKE) -f $(COV_DIR)/dfl/Makefile COV_VERILATOR="$(COV_VERILATOR)" COV_FLAGS="$(COV_FLAGS)"

.PHONY: $(DFL_BUILDS:%=cov-dfl-%) $(DFL_UNIT_BENCHES:%=cov-dfl-unit-%) cov-dfl-merge cov-dfl-report

coverage-dfl:
	@rm -rf $(DFL_DATA_DIR)
	@mkdir -p $(DFL_DATA_DIR)
	$(MAKE) -f $(COV_DIR)/Makefile -j $(DFL_PARALLEL) \
	  $(DFL_BUILDS:%=cov-dfl-%) $(DFL_UNIT_BENCHES:%=cov-dfl-unit-%)
	$(MAKE) -f $(COV_DIR)/Makefile cov-dfl-merge
	$(MAKE) -f $(COV_DIR)/Makefile cov-dfl-report

$(DFL_BUILDS:%=cov-dfl-%): cov-dfl-%:
	$(DFL_MAKE) BUILD=$* BUILD_DIR=$(DFL_BUILD_DIR)/$* DATA_DIR=$(DFL_DATA_DIR)/$* \
	  GROUP=$(DFL_GROUP_$*) TIMEOUT=$(DFL_TIMEOUT) cov-top

$(DFL_UNIT_BENCHES:%=cov-dfl-unit-%): cov-dfl-unit-%:
	$(DFL_MAKE) BUILD_DIR=$(DFL_BUILD_DIR)/unit/$* DATA_DIR=$(DFL_DATA_DIR)/default cov-unit-$*

# One merge per build, and one of both, which the target judges
cov-dfl-merge:
	@for build in $(DFL_BUILDS); do \
	  verilator_coverage --write $(DFL_BUILD_DIR)/merged_$$build.dat \
	    $$(find $(DFL_DATA_DIR)/$$build -name '*.dat' | sort) && \
	  verilator_coverage --write-info $(DFL_BUILD_DIR)/merged_$$build.info \
	    $(DFL_BUILD_DIR)/merged_$$build.dat || exit 1; \
	done
	verilator_coverage --write $(DFL_BUILD_DIR)/merged.dat $(DFL_BUILDS:%=$(DFL_BUILD_DIR)/merged_%.dat)
	verilator_coverage --write-info $(DFL_BUILD_DIR)/merged.info $(DFL_BUILD_DIR)/merged.dat
	rm -rf $(DFL_BUILD_DIR)/annotated
	verilator_coverage --annotate $(DFL_BUILD_DIR)/annotated $(DFL_BUILD_DIR)/merged.dat > /dev/null

cov-dfl-report:
	@status=0; \
	for build in $(DFL_BUILDS); do \
	  echo "DEFLATE engine, $$build build"; \
	  python3 $(COV_DIR)/report.py --root $(REPO_DIR) --scope rtl/dfl \
	    --info $(DFL_BUILD_DIR)/merged_$$build.info --data $(DFL_BUILD_DIR)/merged_$$build.dat \
	    --tests $(DFL_DATA_DIR)/$$build $(DFL_EXCLUDE) --min-line $(MIN_LINE) --min-branch $(MIN_BRANCH) \
	    --out $(DFL_BUILD_DIR)/report_$$build.txt > /dev/null || status=1; \
	  sed -n "1,/^total/p;\$$p" $(DFL_BUILD_DIR)/report_$$build.txt || status=1; \
	  echo; \
	done; \
	echo "DEFLATE engine, both builds"; \
	python3 $(COV_DIR)/report.py --root $(REPO_DIR) --scope rtl/dfl \
	  --info $(DFL_BUILD_DIR)/merged.info --data $(DFL_BUILD_DIR)/merged.dat \
	  --tests $(DFL_DATA_DIR) $(DFL_EXCLUDE) --min-line $(MIN_LINE) --min-branch $(MIN_BRANCH) \
	  --out $(DFL_BUILD_DIR)/report.txt $(if $(filter 1,$(REQUIRE_COVERS)),--require-covers) \
	  $(DFL_NOT_RUN) || status=1; \
	exit $$status
