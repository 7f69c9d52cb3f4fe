# =============================================================================
# config.mk
# Layout settings of one unit on ASAP7
# =============================================================================

# UNIT names the module to lay out and NETLIST its synthesized netlist. Both
# are given by the make target that runs the flow.
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)

export VERILOG_FILES       = $(NETLIST)
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE            = $(SYN_DIR)/ccd_top.sdc

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

MACRO_NAMES = fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_64x21 \
              fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_256x256 \
              fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 \
              fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# With the shared halo of 2 um, the calendar's macros lined the bottom edge of
# its core about 2 um apart, where 5,772 of its 9,407 pins lie, and global
# routing stopped with 1,844 nets to pass 1,033 tracks among them. Its macros
# keep a full halo of 3 um on every side, from each other and from the edge.
ifeq ($(DESIGN_NAME),ccd_calendar)
  export RTLMP_ARGS = -halo_width 3 -halo_height 3 -use_full_halo -target_util $(PLACE_DENSITY)
endif

# Most of the packer's 72 macros filled the lower half of its die about 2 um
# apart, and global routing stopped with 13% of the die asking for more than
# detailed routing can fill. Its macros keep the same full halo, and its die
# is drawn at 30% (below).
ifeq ($(DESIGN_NAME),ccd_packer)
  export RTLMP_ARGS = -halo_width 3 -halo_height 3 -use_full_halo -target_util $(PLACE_DENSITY)
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# The packer's die at 40% left global routing congested round its macros
ifeq ($(DESIGN_NAME),ccd_packer)
  export CORE_UTILIZATION = 30
endif

# The reset synchronizer is two registers, whose die at 40% leaves no room
# for the power straps, so it gets a fixed die on the row and site grid
ifeq ($(DESIGN_NAME),ccd_reset_sync)
  export CORE_UTILIZATION =
  export DIE_AREA         = 0 0 16.2 16.2
  export CORE_AREA        = 2.16 2.16 14.04 14.04
endif

# The scheduling units have up to 19,000 port bits, more than every second
# track of the die edge holds, so pins may take every track.
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# The placer's 26,628 port bits need a second layer pair at the die edge
ifeq ($(DESIGN_NAME),ccd_placer)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

# Hold is repaired with some margin at the fast corner, because the port
# budgets have a minimum delay of zero.
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
