# Layout of the block under OpenROAD-flow-scripts on ASAP7. The netlist comes
# from the project's synthesis (SYNTH_NETLIST_FILES), so the flow skips its own.

LAYOUT_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

export PLATFORM    = asap7
export DESIGN_NAME = lfg_top
export SDC_FILE    = $(LAYOUT_DIR)/lfg_top.sdc
export BLOCK_SDC   = $(PROJECT_DIR)/syn/lfg_top.sdc

# Synthesized netlist, handed in by the Makefile
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/pnr-reduced/lfg_top.v

# Macros
MACROS := $(basename $(notdir $(wildcard $(PROJECT_DIR)/rtl/macros/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners. The macro models exist at the typical corner only, so both lists
# take the same files for them.
export CORNERS      = WC BC
export CORNER       = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Die and placement
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# Reset trees left out of the floorplan's timing
export PRE_FLOORPLAN_TCL  = $(LAYOUT_DIR)/pre_floorplan.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)/post_floorplan.tcl

export NUM_CORES ?= $(shell nproc)

# Setup at the slow corner and hold at the fast one, and their worst paths
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/post_final_report.tcl
