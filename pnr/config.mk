# ============================================================================
# config.mk : layout settings shared by every unit
# ============================================================================

# The caller sets DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME for each run.

PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(abspath $(PNR_HOME)/../syn/ade_cte.sdc)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

# Every shape that the RAM wrappers can pick. The fake macros have no GDS.
RAM_SHAPES := fakeregfile_64x64 fakeregfile_32x46 \
              fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39

export ADDITIONAL_LEFS  = $(foreach shape,$(RAM_SHAPES),$(PLATFORM_DIR)/lef/$(shape).lef)
export ADDITIONAL_LIBS  = $(foreach shape,$(RAM_SHAPES),$(PLATFORM_DIR)/lib/NLDM/$(shape).lib)
export GDS_ALLOW_EMPTY  = fake.*

# The platform's 10 um halo with 30 % utilization routed worse than 2 um,
# because the faults came from the pins of one macro shape, not from crowding.
# The RAM wrapper no longer picks that shape.
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 25

# Reset timing from the clock tree on
export PRE_CTS_TCL          = $(abspath $(PNR_HOME)/reset.tcl)
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(PNR_HOME)/reset.tcl)
export PRE_FINAL_REPORT_TCL = $(abspath $(PNR_HOME)/reset.tcl)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(abspath $(PNR_HOME)/report.tcl)
