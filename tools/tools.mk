# ============================================================================
# tools.mk : commands of the team tools for the top Makefile
# ============================================================================

# Every recipe that names a tool or holds its options is defined here. The
# Makefile calls them with the top, the build list and the design list.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

SIM          := poppy sim
SIM_VERILATE := poppy verilate
SYNTH        := gatesyn
EQUIV        := eqcheck

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

# Latches, combinational loops, undriven and multiply driven nets are refused.
# The macro models are read as trusted cells, so only their ports count.
ELAB_MACROS = $(foreach model,$(wildcard rtl/common/macros/*.sv),--ours $(model))

# $(call elab_cmd,top,build list,design list)
elab_cmd = $(SYNTH) lint --top $(1) --rules chip --no-latches $(ELAB_MACROS) -f $(2) -F $(3)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# $(call synth_cmd,top,build list,design list,output folder)
synth_cmd = $(SYNTH) $(TOOLS_DIR)/synth.tcl $(1) $(2) $(3) $(4) > $(4)/$(1).log 2>&1

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# $(call sim_cmd,top,seed,list options)
sim_cmd = $(SIM) --top $(1) --seed $(2) $(3)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# Synthesis, layout, results and equivalence of one unit. Writes UNIT.summary
# in the output folder and fails if any figure misses.
# $(call pnr_cmd,unit,build list,design list,output folder)
pnr_cmd = $(TOOLS_DIR)/pnr.sh $(1) $(2) $(3) $(4) > $(4)/$(1).log 2>&1

# Synthesis of the top, one top-level test on its netlist and a reset from X.
# The test arguments are the test, its seed, the testbench folder, the reset
# testbench and its package.
# $(call pnr_gate_cmd,top,build list,design list,output folder,test arguments)
pnr_gate_cmd = $(TOOLS_DIR)/pnr_gate.sh $(1) $(2) $(3) $(4) $(5) > $(4)/gate.log 2>&1

# ----------------------------------------------------------------------------
# Equivalence across revisions
# ----------------------------------------------------------------------------

# Synthesis of a unit from the RTL of a git revision, checked against the RTL
# of the work tree. Prints the result and fails unless the check passes.
# $(call equiv_rtl_cmd,unit,revision,build list,design list,output folder)
equiv_rtl_cmd = $(TOOLS_DIR)/equiv_rtl.sh $(1) $(2) $(3) $(4) $(5)
