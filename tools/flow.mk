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
