SHELL := /bin/bash
BUILD_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
COVER_JOBS ?= 3
COVER_BUILD_JOBS ?= $(shell nproc)
BUILDS := large small

include tools/flow.mk

CASES_OUT := $(BUILD_DIR)/cases
include dv/tests/cases/cases.mk

.PHONY: all ci lint test regress elab ports coverage coverage-models coverage-runs model synth synth-unit mutants formal planted pnr pnr-programs pnr-gates clean

all: lint test elab

ci: lint test elab mutants formal

# lint: verilator -Wall and slang on each shipped build
lint: $(BUILDS:%=lint-%)

lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/eb_waivers.vlt -f rtl/eb_$*.f -f rtl/eb_macros.f --top-module eb_top
	$(SLANG) -q -f rtl/eb_$*.f -f rtl/eb_macros.f --top eb_top

# test: unit and top-level tests on fixed seeds
test: cases
	$(PYTHON) dv/run_tests.py

# regress: the rows of the test list marked regress, further seeds that ci leaves out
regress: cases
	$(PYTHON) dv/run_tests.py --regress

# coverage: unit tests and chosen top-level runs in Verilator, line, branch and cover points
coverage: cases
	$(PYTHON) dv/run_coverage.py --jobs $(COVER_JOBS) --build-jobs $(COVER_BUILD_JOBS)

# the same in two steps, so that the models can build while other stages run
coverage-models:
	$(PYTHON) dv/run_coverage.py --build-only --build-jobs $(COVER_BUILD_JOBS)

coverage-runs: cases
	$(PYTHON) dv/run_coverage.py --no-build --jobs $(COVER_JOBS)

# elab: synthesis reads the whole design, refusing latches, loops, undriven and multiply driven nets
elab: $(BUILDS:%=elab-%)

elab-%:
	mkdir -p $(BUILD_DIR)/elab
	$(call synth_lint,eb_top,rtl/eb_$*.f,$(BUILD_DIR)/elab/$*)

# ports: every path from an input to an output of the same cycle must be in the port timing table
ports:
	mkdir -p $(BUILD_DIR)/ports
	$(call port_gates,eb_top,rtl/eb_large.f,$(BUILD_DIR)/ports/eb_top.gates.v)
	$(PYTHON) syn/port_paths.py $(BUILD_DIR)/ports/eb_top.gates.v --report $(BUILD_DIR)/ports/paths.txt

# protocol models, outside ci
MODELS := $(basename $(notdir $(wildcard model/*.m)))

model: $(MODELS:%=model-%)

model-%:
	mkdir -p $(BUILD_DIR)/model
	$(RUMUR) model/$*.m --output $(BUILD_DIR)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD_DIR)/model/$* $(BUILD_DIR)/model/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/model/$*

# full-size synthesis at the slow corner
synth:
	mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,eb_top,rtl/eb_large.f,$(BUILD_DIR)/synth/eb_top)

synth-unit:
	mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,$(UNIT),rtl/eb_large.f,$(BUILD_DIR)/synth/$(UNIT))

# layout outside ci: the small build whole, the large build unit by unit
PNR_BLOCKS := small eb_capture eb_compare eb_sbuf eb_quota eb_fwd eb_epoch eb_ckpt eb_io eb_irq \
  eb_drain eb_ras eb_csr
PNR_UNITS := $(filter-out small,$(PNR_BLOCKS))
# The small build also keeps its reset synchronizer as a module, because the equivalence check
# finds no partner for a register that clears other registers of the same part.
PNR_KEEP := $(PNR_UNITS) eb_rst_sync
pnr_top = $(if $(filter small,$(1)),eb_top,$(1))
pnr_list = $(if $(filter small,$(1)),rtl/eb_small.f,rtl/eb_large.f)
pnr_units = $(if $(filter small,$(1)),$(PNR_KEEP))

# The netlist test's programs are built first, so that a missing cross compiler or ISA simulator
# stops make pnr at once and not after the layouts.
PNR_GATES_TRACES := $(foreach prog,stream_half sameline basic,$(foreach pair,$(CASES_PAIRS),$(CASES_OUT)/$(prog)_p$(pair).trace))

pnr: pnr-programs $(PNR_BLOCKS:%=pnr-%) pnr-gates

pnr-programs:
	@for tool in $(CASES_CC) $(CASES_ISS) dtc; do command -v $$tool > /dev/null || { echo "pnr: $$tool is missing, and the netlist test's programs need it (README, Layout)"; exit 1; }; done
	$(MAKE) --no-print-directory $(PNR_GATES_TRACES)

pnr-%:
	$(MAKE) --no-print-directory pnr-synth-$*
	$(call pnr_layout,$*)
	$(MAKE) --no-print-directory -k pnr-check-$* pnr-equiv-$*

# the layout netlist alone, as pnr-gates needs for the small build
pnr-synth-%:
	$(call pnr_synth,$(call pnr_top,$*),$(call pnr_list,$*),build/pnr/$*/synth,$(call pnr_units,$*))

pnr-check-%:
	$(PYTHON) syn/pnr/check_reports.py build/pnr/$*

# the small build: its synthesized netlist unit by unit against the rtl, then the routed netlist
# against the synthesized one
pnr-equiv-%:
	$(if $(call pnr_units,$*),$(call pnr_equiv_units,$*,$(call pnr_top,$*),$(call pnr_list,$*),$(call pnr_units,$*)),$(call pnr_equiv,$*,$(call pnr_top,$*),$(call pnr_list,$*)))

# the small build's netlist in a top-level test, from x
pnr-gates: $(PNR_GATES_TRACES)
	@test -s build/pnr/small/synth/eb_top.v || { echo "pnr-gates: no small build netlist, run make pnr-synth-small"; exit 1; }
	$(call pnr_gates,1,+test=uc1_upset +cases=$(CASES_OUT) +points=40 +known_after_reset)

# one-line rtl faults against each unit's own test
mutants:
	$(PYTHON) dv/mutants/run_mutants.py

# formal: SymbiYosys proofs of the five system properties on the formal build
formal:
	$(PYTHON) formal/run_formal.py

# planted: each deliberate fault of formal/planted.tsv must fire its property's assertion
planted: cases
	$(PYTHON) formal/plant.py

clean:
	rm -rf $(BUILD_DIR)
