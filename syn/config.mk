# DESIGN
PNR_BUILD ?= small
PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_SYNTH_DIR ?= $(PROJECT_DIR)/build/synth/$(PNR_BUILD)

export DESIGN_NAME = wf_home_node
export DESIGN_NICKNAME = wf_home_node_$(PNR_BUILD)
export PLATFORM = asap7
export SYNTH_NETLIST_FILES = $(PNR_SYNTH_DIR)/wf_home_node.v
export SDC_FILE = $(PROJECT_DIR)/syn/wf_home_node.sdc

# MACROS
MACRO_NAMES := $(basename $(notdir $(shell sed -e 's://.*::' $(PROJECT_DIR)/rtl/macros.f)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.65

# The large build places its register files by hand, gives every macro a wide halo on its pin
# side, sets every macro's pins on the routing grid, checks that after the supply grid, and
# puts the ports on the sides of the units that use them.
ifeq ($(PNR_BUILD),large)
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/macro_place.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_DIR)/syn/macro_align.tcl
export POST_PDN_TCL = $(PROJECT_DIR)/syn/macro_check.tcl
export IO_CONSTRAINTS = $(PROJECT_DIR)/syn/io_pins.tcl
# At a density of 0.65 the hold repair after global routing found the rows packed next to the
# port registers and stopped short. A lower density and a 20 ps hold margin leave it room.
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 20
endif

# STEPS
export PRE_FLOORPLAN_TCL = $(PROJECT_DIR)/syn/reset_paths_off.tcl
export PRE_CTS_TCL = $(PROJECT_DIR)/syn/reset_paths_on.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/signoff.tcl
