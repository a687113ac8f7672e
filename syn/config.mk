# Chamonix-DCOH layout settings

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# Design
export PLATFORM = asap7
export DESIGN_NAME ?= chx_dcoh
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(SYN_DIR)/chx_dcoh.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the platform
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The fake macros have no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair hold with room to spare, because detailed routing was seen to take
# 20 to 45 ps off the fast corner's register-to-port paths after the last repair
export HOLD_SLACK_MARGIN = 40

# Spread the units whose macros leave little room for the cells
ifneq ($(filter chx_data_array chx_tag_pipe,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 35
endif

# Place the accelerator port's 25 register file macros by hand in six columns
# with a channel of cells in front of each pin edge. In six attempts with the
# flow's macro placer the router left 295 to 1,599 M4 violations at the pins.
# The die is fixed because the placement script spreads the columns across the
# core. The rows end 4 um from the macros to leave the pin escape free of cells.
ifeq ($(DESIGN_NAME),chx_axi_port)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 240 240
export CORE_AREA = 2.052 2.16 237.924 237.6
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/chx_axi_port_macros.tcl
export MACRO_ROWS_HALO_X = 4
endif

# The host interface has 4,280 port bits on a small core, so its edge sets its size
ifeq ($(DESIGN_NAME),chx_host_if)
export CORE_UTILIZATION = 25
endif

# Spread the tracker, whose entries and CAM crowd the global routes. At 45% and
# a density of 0.60 the global router still had 114,000 tracks of overflow after
# 12 of its 30 extra iterations, 30 minutes into the stage.
ifeq ($(DESIGN_NAME),chx_tracker)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# Report every corner and count unrouted nets at the end
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
