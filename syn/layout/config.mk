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

MACRO_NAMES = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# The platform abstract of fakeregfile_128x64 draws its M4 supply rails 24 nm
# from the ends of its M4 signal pins, closer than the corner and end-of-line
# spacing of M4, so half of its pins cannot be reached without a spacing
# fault. The layout reads a copy whose rails end 96 nm from the pin edge, as
# in fakeregfile_32x46 and fakeregfile_64x64. MACRO_ABSTRACT = platform
# reads the platform abstract as it is.
MACRO_ABSTRACT  ?= fixed
FIXED_ABSTRACTS  = fakeregfile_128x64
ABSTRACT_SOURCE := $(or $(PLATFORM_DIR),$(FLOW_HOME)/platforms/$(PLATFORM))/lef
ABSTRACT_DIR    := $(or $(WORK_HOME),.)/abstracts

ifeq ($(MACRO_ABSTRACT),fixed)
ABSTRACT_STATUS := $(shell mkdir -p $(ABSTRACT_DIR) && \
  $(foreach m,$(FIXED_ABSTRACTS),python3 $(LAYOUT_DIR)/macro_abstract.py \
    $(ABSTRACT_SOURCE)/$(m).lef $(ABSTRACT_DIR)/$(m).lef &&) echo ok)
ifneq ($(ABSTRACT_STATUS),ok)
$(error the register-file abstracts could not be written to $(ABSTRACT_DIR))
endif
macro_lef = $(if $(filter $(1),$(FIXED_ABSTRACTS)),$(ABSTRACT_DIR),$(PLATFORM_DIR)/lef)/$(1).lef
else
macro_lef = $(PLATFORM_DIR)/lef/$(1).lef
endif

export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(call macro_lef,$(m)))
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
