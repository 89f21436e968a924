# ============================================================================
# config.mk : layout settings of Melfi-TSU on ASAP7
# ============================================================================

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_DIR    := $(abspath $(LAYOUT_DIR)/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM    = asap7
export DESIGN_NAME ?= mtsu_build
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The netlist comes from synthesis (SYNTH_NETLIST_FILES), so the flow's own
# synthesis step only copies it.
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(SYN_DIR)/constraints.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER  = WC
export CORNERS = WC BC

# ----------------------------------------------------------------------------
# Register-file macros
# ----------------------------------------------------------------------------

MACRO_NAMES = fakeregfile_32x46 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The macros have one Liberty file, read at both corners.
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60

# The register block alone has 4,783 ports, more than every second track of
# its die edge can take, so its pins may use every track.
ifeq ($(DESIGN_NAME),mtsu_regs)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Recovery and removal checks are left out until the reset nets are buffered
# after global placement, because an unbuffered reset tree would draw every
# early repair to a few thousand-load nets.
export PRE_FLOORPLAN_TCL           = $(LAYOUT_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(LAYOUT_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL        = $(LAYOUT_DIR)/data_pins_only.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN ?= 5

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff_report.tcl
