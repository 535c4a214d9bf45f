# BLOCK is small (the small build whole) or one unit of the large build
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BLOCK ?= small

export PLATFORM = asap7
export DESIGN_NICKNAME = $(BLOCK)
export DESIGN_NAME = $(if $(filter small,$(BLOCK)),eb_top,$(BLOCK))
export WORK_HOME = $(PNR_ROOT)/build/pnr/$(BLOCK)

# synthesized netlist, taken as it is
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_ROOT)/syn/eb.sdc

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC

# sram macros
MACRO_NAMES = $(notdir $(basename $(wildcard $(PLATFORM_HOME)/asap7/lef/fakeram*.lef $(PLATFORM_HOME)/asap7/lef/fakeregfile*.lef)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_HOME)/asap7/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_HOME)/asap7/lib/NLDM/$(name).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The hold buffers HB1xp67 to HB4xp67 stay usable, unlike the platform's other xp cells. Every
# input path needs about the clock tree's latency of hold delay (above 200 ps), because the
# input minimum delay of 50 ps counts from the ideal edge, and BUFx2 alone takes five or more
# cells an input.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* \
  M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1

# pins on every track, because the units have up to about 3,000 port bits
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair margins in picoseconds
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 5

# hooks after the clock tree, global route and final report
export POST_CTS_TCL = $(PNR_ROOT)/syn/pnr/cts_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/grt_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/final_checks.tcl
