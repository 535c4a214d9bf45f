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
RAM_NAMES = $(filter fakeram%,$(MACRO_NAMES))
REGFILE_NAMES = $(filter fakeregfile%,$(MACRO_NAMES))

# The register files' M4 obstruction leaves a 0.1 um strip open along the pin edge, where the
# router put wires against the power pins (over 700 violations). The copies read by the flow
# block all of M4, as the RAMs' own views do.
REGFILE_LEF_DIR = $(WORK_HOME)/lef
$(shell mkdir -p $(REGFILE_LEF_DIR) && for name in $(notdir $(basename $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeregfile*.lef))); do \
  awk '/^  SIZE/ { w = $$2; h = $$4 } /^  OBS/ { obs = 1 } obs && /LAYER M4/ { m4 = 1 } \
  obs && m4 && /RECT/ { print "    RECT 0 0 " w " " h " ;"; m4 = 0; next } { print }' \
  $(FLOW_HOME)/platforms/asap7/lef/$$name.lef > $(REGFILE_LEF_DIR)/$$name.lef; done)

export ADDITIONAL_LEFS = $(foreach name,$(RAM_NAMES),$(PLATFORM_HOME)/asap7/lef/$(name).lef) \
  $(foreach name,$(REGFILE_NAMES),$(REGFILE_LEF_DIR)/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_HOME)/asap7/lib/NLDM/$(name).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 4 2

# Macros are kept unmirrored with their origin on the track grid, so that the M4 pins along
# their west edge sit on the M3 and M5 tracks.
export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/syn/pnr/macro_snap.tcl

# The small build's netlist keeps its units as modules, for the proof of the synthesized netlist
# unit by unit, and the layout reads it flat. Its routed netlist is then proved against the
# synthesized one whole.

# The macro placer had not placed the earlier store buffer's 16 macros after 20 minutes (614,000
# cells), so the store buffer's macros are placed by a script: the bank macros in rows along the
# bottom and top edges, the tag register files in two columns at the east edge.
ifeq ($(BLOCK),eb_sbuf)
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/sbuf_macros.tcl
endif

# The hold buffers HB1xp67 to HB4xp67 stay usable, unlike the platform's other xp cells. Hold
# repair still pads most short paths between registers, because the hold check carries the 50 ps
# clock uncertainty and the margin below.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* \
  M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# Stated clock tree latency of each block in picoseconds, WC (late) and then BC (early). These
# steer placement and the repairs before the tree only, because the virtual clock takes the
# measured medians once the tree is built (latency.tcl).
CLOCK_LATENCY_small = 455 256
CLOCK_LATENCY_eb_capture = 114 59
CLOCK_LATENCY_eb_compare = 185 96
CLOCK_LATENCY_eb_sbuf = 398 238
CLOCK_LATENCY_eb_quota = 96 50
CLOCK_LATENCY_eb_fwd = 195 104
CLOCK_LATENCY_eb_epoch = 109 57
CLOCK_LATENCY_eb_ckpt = 191 99
CLOCK_LATENCY_eb_io = 188 98
CLOCK_LATENCY_eb_irq = 137 71
CLOCK_LATENCY_eb_drain = 227 118
CLOCK_LATENCY_eb_ras = 219 114
CLOCK_LATENCY_eb_csr = 151 76

ifneq ($(words $(CLOCK_LATENCY_$(BLOCK))),2)
$(error no clock latency stated for block $(BLOCK))
endif
export CLOCK_LATENCY_LATE = $(word 1,$(CLOCK_LATENCY_$(BLOCK)))
export CLOCK_LATENCY_EARLY = $(word 2,$(CLOCK_LATENCY_$(BLOCK)))

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1

# pins on every track, because the units have up to about 3,000 port bits
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair margins in picoseconds
export SETUP_SLACK_MARGIN ?= 10
# Hold at the fast corner lost up to 29 ps from placement to routed wires.
export HOLD_SLACK_MARGIN ?= 35

# hooks after the clock tree, global route and final report
# The flow's own repair after the tree moves into the hook, behind the latency update.
export LATENCY_TCL = $(PNR_ROOT)/syn/pnr/latency.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_ROOT)/syn/pnr/cts_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/grt_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/final_checks.tcl
