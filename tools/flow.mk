# commands of the team's simulator, synthesis, equivalence and layout tools

FLOW_HOME ?= /opt/orfs/flow
NPROC ?= $(shell nproc)
ASAP7_NLDM := $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_CELL_LIBS := \
  $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# macro libraries come last: the first library sets the time unit
SYNTH_MACRO_LIBS := $(sort $(wildcard $(ASAP7_NLDM)/fakeram*.lib $(ASAP7_NLDM)/fakeregfile*.lib))
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.v rtl/macros/*.sv))

# synth_lint TOP FILELIST OUTPREFIX
define synth_lint
	gatesyn lint --top $(1) --rules chip --no-latches \
	  $(addprefix --ours ,$(MACRO_MODELS)) \
	  -f $(2) 2>&1 | tee $(3).lint.log; test $${PIPESTATUS[0]} -eq 0
	@! grep -n 'SV-276' $(3).lint.log || { echo "synthesis lint: read past the end of an array"; exit 1; }
endef

# synth_run TOP FILELIST OUTPREFIX: netlist, then results, paths, cells and macros in the log
define synth_run
	gatesyn tools/synth.tcl $(1) $(2) syn/eb.sdc $(3) $(NPROC) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) \
	  2>&1 | tee $(3).log; test $${PIPESTATUS[0]} -eq 0
endef

# port_gates TOP FILELIST OUT: the design as one-bit gates before mapping, for the port path check
define port_gates
	rm -f $(3)
	gatesyn tools/ports.tcl $(1) $(2) $(3) $(NPROC) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) \
	  > $(3).log 2>&1 || { tail -n 20 $(3).log; exit 1; }
	test -s $(3)
endef

# layout: gatesyn netlist, laypnr under the stock flow, eqcheck of the routed netlist
LAYPNR ?= $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 1800
PNR_CONFIG := $(abspath syn/pnr/config.mk)
# laypnr's own options and commands: a skew limit for the tree (its default is a tenth of the
# period) and timing repair on extracted wires after detailed routing
PNR_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 30
# The macro placer keeps a macro's halo on its pin side only, unless told otherwise, and
# macro_snap.tcl then turns every macro to R0. A macro turned round had its pins 0.26 um from
# its neighbour's edge (201 router violations on eb_fwd), so the halo is asked for on all sides.
# The other arguments are the flow's own settings, which RTLMP_ARGS replaces.
PNR_RTLMP_ARGS := -max_num_level $$(RTLMP_MAX_LEVEL) -halo_width $$(word 1,$$(MACRO_PLACE_HALO)) \
  -halo_height $$(word 2,$$(MACRO_PLACE_HALO)) -min_ar $$(RTLMP_MIN_AR) -area_weight $$(RTLMP_AREA_WT) \
  -wirelength_weight $$(RTLMP_WIRELENGTH_WT) -outline_weight $$(RTLMP_OUTLINE_WT) \
  -boundary_weight $$(RTLMP_BOUNDARY_WT) -notch_weight $$(RTLMP_NOTCH_WT) \
  -report_directory $$(OBJECTS_DIR)/rtlmp -target_util $$(PLACE_DENSITY) -use_full_halo
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  'CTS_ARGS=$(PNR_CTS_ARGS)' 'RTLMP_ARGS=$(PNR_RTLMP_ARGS)' \
  POST_DETAIL_ROUTE_TCL=$(abspath tools/pnr_route.tcl)

# Setup repair spends little on a clock that one end misses by over a tenth of the period, and
# the repair on routed wires then makes no setup round. The small build's W ready path, timed
# during repair from the late latency to the early one, is such an end, and its first layout
# ended with 231 other ends short of setup. For that block the other ends are repaired anyway
# (pnr_repair.tcl before the clock tree, global and detailed routing) at a higher price of
# period, which the core's free room allows, and the routed repair takes any gain. laypnr's own
# variables for these settings reach no step of the stock flow, so a hook sets them.
PNR_REPAIR_TCL := $(abspath tools/pnr_repair.tcl)
PNR_REPAIR_small := PRE_CTS_TCL=$(PNR_REPAIR_TCL) PRE_GLOBAL_ROUTE_TCL=$(PNR_REPAIR_TCL) \
  PRE_DETAIL_ROUTE_TCL=$(PNR_REPAIR_TCL) PNR_ROUTED_ALL_GAINS=1

# no power-up value for an unreset register, so the netlist behaves as silicon that starts unknown
PNR_SYNTH_ARGS ?= --keep-power-up

# the platform's barred cells and tie cells, so synthesis maps to what layout may use
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_TIE_CELLS := TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H

# The units of a build laid out whole stay modules, each built in place with the times of the
# whole design but with nothing crossing its ports, so that every unit can be proved on its own.
# Two places of one unit with other parameters become two modules, named by their parameters as
# the reference names its boxes.
pnr_keep_args = $(if $(1),--in-place --boxes-by-parameters $(addprefix --keep ,$(1)))

# pnr_synth TOP FILELIST DIR [UNITS]: netlist DIR/TOP.v with its stages for the equivalence check,
# aiming like synth.tcl at 0.928 of the period so that 150 ps are left for layout
define pnr_synth
	rm -rf $(3) && mkdir -p $(3)
	gatesyn --top $(1) --threads $(PNR_CORES) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)') --tie-cells $(PNR_TIE_CELLS) \
	  --same-polarity --figures 'aim 0.928' $(PNR_SYNTH_ARGS) $(call pnr_keep_args,$(4)) \
	  --sdc syn/eb.sdc --stages $(3)/stages --stat $(3)/stat.txt \
	  -o $(3)/$(1).v -f $(2) > $(3)/synth.log 2>&1 || { tail -n 20 $(3)/synth.log; exit 1; }
	grep 'FLOW-040' $(3)/synth.log
endef

# pnr_layout BLOCK: the flow from the copied netlist to the routed design
define pnr_layout
	$(PNR_FLOW) BLOCK=$(1) clean_all > /dev/null
	$(PNR_FLOW) BLOCK=$(1) do-yosys
	$(PNR_FLOW) BLOCK=$(1) $(PNR_REPAIR_$(1)) \
	  -o $(CURDIR)/build/pnr/$(1)/results/asap7/$(1)/base/1_2_yosys.v \
	  -o $(CURDIR)/build/pnr/$(1)/results/asap7/$(1)/base/1_2_yosys.sdc finish
endef

# pnr_gates SEED PLUSARGS..: a top-level test of the small build on its synthesized netlist,
# from x, with the platform's cell models and no timing
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v))

define pnr_gates
	mkdir -p build/pnr/small/gates
	printf '%s\n' +incdir+rtl/include +incdir+dv/env +incdir+dv/tb +define+EB_SMALL +define+EB_NETLIST \
	  rtl/eb_pkg.sv rtl/lib/eb_ram_pkg.sv rtl/eb_sbuf_pkg.sv -f rtl/eb_macros.f \
	  build/pnr/small/synth/eb_top.v dv/env/eb_env_pkg.sv dv/env/eb_core_model.sv \
	  dv/env/eb_axi_mem.sv dv/env/eb_apb_driver.sv dv/tb/tb_top.sv $(ASAP7_CELL_MODELS) \
	  > build/pnr/small/gates/files.f
	tools/sim.sh build/pnr/small/gates/files.f tb_top $(1) $(2) -nospecify --timescale 1ns/1ps \
	  > build/pnr/small/gates/s$(1).log 2>&1; status=$$?; tail -n 4 build/pnr/small/gates/s$(1).log; \
	  grep -q 'TEST PASSED' build/pnr/small/gates/s$(1).log && test $$status -eq 0
endef

# pnr_equiv BLOCK TOP FILELIST: the routed netlist against the rtl, within PNR_EQ_BUDGET seconds
define pnr_equiv
	tools/pnr_equiv.sh $(1) $(2) $(3) $(PNR_EQ_BUDGET)
endef

# pnr_equiv_units BLOCK TOP FILELIST UNITS: the synthesized netlist unit by unit and the top with
# the units as boxes, then the routed netlist against the synthesized one, within PNR_EQ_BUDGET
# seconds each; PNR_EQ_NETLIST=synth stops after the synthesized netlist
PNR_EQ_NETLIST ?= routed

define pnr_equiv_units
	PNR_EQ_NETLIST=$(PNR_EQ_NETLIST) tools/pnr_equiv_units.sh $(1) $(2) $(3) $(PNR_EQ_BUDGET) $(4)
endef
