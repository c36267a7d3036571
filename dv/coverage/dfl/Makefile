# ============================================================================
# Makefile : DEFLATE engine coverage of one build or unit bench
# ============================================================================

# The coverage Makefile one folder up calls this one once per build and unit
# bench, and passes BUILD, BUILD_DIR, DATA_DIR, GROUP, COV_VERILATOR and
# COV_FLAGS on the command line.
DFL_COV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
COV_DIR     := $(abspath $(DFL_COV_DIR)/..)

# Sources, test list and runner of the DEFLATE testbench
include $(COV_DIR)/../dfl/Makefile

.DEFAULT_GOAL := cov-top

COV_VERILATOR ?= verilator
DATA_DIR      ?= $(BUILD_DIR)/data
TIMEOUT       ?= 900
DFL_UNIT_SEEDS ?= 1

COV_TOP_SRCS := $(COV_DIR)/ade_cov_dump.sv \
                $(wildcard $(DFL_COV_DIR)/ade_dfl_*cover.sv) \
                $(DFL_COV_DIR)/ade_cov_bind_dfl.sv \
                $(DFL_COV_DIR)/ade_cov_bind_dfl_tree.sv \
                $(DFL_COV_DIR)/ade_cov_bind_dfl_dec.sv \
                $(COV_DIR)/ade_cov_dump.cpp

# Unit benches get the writer and the cover points of their unit only
COV_UNIT_SRCS_tree := $(COV_DIR)/ade_cov_dump.sv \
                      $(DFL_COV_DIR)/ade_dfl_tree_cover.sv \
                      $(DFL_COV_DIR)/ade_dfl_build_cover.sv \
                      $(DFL_COV_DIR)/ade_cov_bind_dfl_tree.sv \
                      $(DFL_COV_DIR)/ade_cov_bind_dfl_unit.sv \
                      $(COV_DIR)/ade_cov_dump.cpp
COV_UNIT_SRCS_dec  := $(COV_DIR)/ade_cov_dump.sv \
                      $(DFL_COV_DIR)/ade_dfl_loop_cover.sv \
                      $(DFL_COV_DIR)/ade_cov_bind_dfl_dec.sv \
                      $(DFL_COV_DIR)/ade_cov_bind_dfl_unit.sv \
                      $(COV_DIR)/ade_cov_dump.cpp

.PHONY: cov-top cov-tb cov-run cov-unit-tree cov-unit-dec

# ============================================================================
# Top testbench
# ============================================================================

cov-top: cov-tb model
	$(MAKE) -f $(DFL_COV_DIR)/Makefile cov-run

cov-tb:
	@mkdir -p $(BUILD_DIR)
	$(COV_VERILATOR) $(COV_FLAGS) $(VERILATE_FLAGS) $(RTL_FILES) $(COV_TOP_SRCS) \
	  $(TB_SRCS) $(DFL_MODEL_SRCS) > $(BUILD_DIR)/tb_build.log 2>&1 || \
	  { tail -30 $(BUILD_DIR)/tb_build.log; exit 1; }

# A failing test still counts its coverage. The test target judges it.
cov-run:
	@mkdir -p $(DATA_DIR)
	ADE_COV_DIR=$(DATA_DIR) $(RUN_TESTS) --group $(GROUP) --timeout $(TIMEOUT) \
	  > $(BUILD_DIR)/tests.txt 2>&1 || true
	@tail -2 $(BUILD_DIR)/tests.txt

# ============================================================================
# Unit benches
# ============================================================================

# Each bench is built by its own Makefile from the default build only
cov-unit-tree cov-unit-dec: cov-unit-%:
	@mkdir -p $(DATA_DIR) $(BUILD_DIR)
	$(MAKE) -C $(DFL_DIR)/unit/$* BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) \
	  VERILATE="$(COV_VERILATOR) $(COV_FLAGS) $(COV_UNIT_SRCS_$*)" \
	  $(BUILD_DIR)/default/Vtb_dfl_$* > $(BUILD_DIR)/build.log 2>&1 || \
	  { tail -30 $(BUILD_DIR)/build.log; exit 1; }
	@for seed in $(DFL_UNIT_SEEDS); do \
	  ADE_COV_DIR=$(DATA_DIR) $(BUILD_DIR)/default/Vtb_dfl_$* +test=unit_dfl_$* +seed=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 +known=$(REPO_DIR)/doc/known_issues.rst | tail -1; \
	done
