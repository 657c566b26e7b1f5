# one unit of the small build through the stock flow on asap7
include $(dir $(lastword $(MAKEFILE_LIST)))units.mk

ifneq ($(words $(filter $(PNR_UNITS),$(PNR_UNIT))),1)
  $(error PNR_UNIT must name one of: $(PNR_UNITS))
endif
ifeq ($(wildcard $(PNR_NETLIST)),)
  $(error PNR_NETLIST must name the unit's netlist)
endif
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP.$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_DIR)/../constraints.sdc

# macros that the netlist instantiates
PNR_MACROS := $(sort $(shell grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(PNR_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for repair, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION.$(PNR_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PNR_DENSITY.$(PNR_UNIT)),0.60)

# Hold is repaired with 15 ps to spare, because the extraction after detailed
# routing moved hold slack by up to 7 ps at BC.
export HOLD_SLACK_MARGIN = 15

# the reset is timed from clock tree synthesis on, and hold is repaired once more after it
export PRE_CTS_TCL = $(PNR_DIR)/reset_timing.tcl
export POST_CTS_TCL = $(PNR_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
