# Llandeilo-SD layout on ASAP7, shared by every top and unit
# DESIGN_NAME, DESIGN_NICKNAME and SYNTH_NETLIST_FILES are given per run.
PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export SDC_FILE = $(PNR_CONFIG_DIR)/lsd_pnr.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC

# The detector's channel store and the decoder's register files
ifneq ($(filter lsd_ldpc_%,$(DESIGN_NAME)),)
  LSD_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
else
  LSD_MACROS = fakeram7_256x256
endif
export ADDITIONAL_LEFS = $(foreach macro,$(LSD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LSD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macro placement
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# lsd_dispatch alone has about 17,000 ports, so its die is sized for its pins, which go
# on every track of two layers each way, rather than for its cells.
export CORE_UTILIZATION = 50
ifeq ($(DESIGN_NAME),lsd_dispatch)
  export CORE_UTILIZATION = 15
endif
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Hold repair aims 10 ps past zero, because routed wires moved a register to
# macro path of lsd_top_1 3 ps past what global routing had left it.
export HOLD_SLACK_MARGIN = 10

# The detailed routes of the one-core decoder left a register to register-file path 1 ps short
# of hold at BC, where hold repair had aimed 10 ps past zero, so the decoder aims 20 ps past it.
ifneq ($(filter lsd_ldpc_%,$(DESIGN_NAME)),)
  export HOLD_SLACK_MARGIN = 20
endif

# Reset timing and per-corner reports. The platform's config sets PLATFORM_TCL after this file,
# so ours overrides it and sources the platform's file itself.
override export PLATFORM_TCL = $(PNR_CONFIG_DIR)/platform.tcl
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/corner_report.tcl
