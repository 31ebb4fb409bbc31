# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)

# =============================================================================
# Design
# =============================================================================

export PLATFORM            = asap7
# A unit is synthesized alone by naming it here, with its default parameters
export DESIGN_NAME        ?= fzo_top

# Default build list, without the simulation models of the platform macros
FILE_LIST                  = $(ROOT_DIR)/rtl/fzo.f
export VERILOG_FILES       = $(addprefix $(ROOT_DIR)/, \
                               $(filter-out rtl/asap7/%, \
                                 $(filter %.sv %.v, $(shell cat $(FILE_LIST)))))
export SDC_FILE            = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# ABC maps each kept module on its own. The flattened default build, about
# two million cells, did not finish its mapping in three hours.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 3000

# =============================================================================
# Memory macros
# =============================================================================

# Every macro that fzo_ram_sp and fzo_ram_1r1w can tile with
RAM_MACROS = fakeram7_64x21  fakeram7_64x25  fakeram7_64x28 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS     = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

export ADDER_MAP_FILE      =

# =============================================================================
# Floorplan and placement
# =============================================================================

# The units have about a thousand pins each, which a denser core cannot
# place on its edges.
export CORE_UTILIZATION    = 30
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

export PDN_TCL             = $(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Hold is repaired with margin, because the fast corner is checked only
# after extraction of the routed layout.
export HOLD_SLACK_MARGIN   = 20

# =============================================================================
# Corners
# =============================================================================

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Yosys abc hangs with a long temporary path
export TMPDIR              = /tmp
