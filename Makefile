# Stanwood-PRML build, test and sign-off targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD ?= build
PYTHON ?= python3
TOP ?= sw_prml_top
TOP_LIST ?= rtl/top/sw_prml_top.f

UNIT_TESTS :=
include $(sort $(wildcard dv/units/*/unit.mk))
-include dv/tb/top.mk

RTL_LISTS := $(sort $(wildcard rtl/*/sw_*.f))
FORMAL_JOBS := $(sort $(wildcard dv/formal/*/*.sby))

.PHONY: ci all lint elab test formal mutants coverage synth synth-units synth-place pnr targets model clean

all: lint elab test

# Verilator -Wall and slang on every shipped file list
lint:
	dv/scripts/lint.sh $(RTL_LISTS)

# Yosys reads the whole design: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# Unit and top-level tests; known failures are listed in dv/known_failures.txt
test: top-tb
	dv/scripts/run_suite.sh $(UNIT_TESTS)

formal:
	dv/scripts/run_formal.sh $(FORMAL_JOBS)

mutants:
	dv/mutants/run.sh

# Line, branch and cover-point coverage over the tests of make test, in a build folder of its own
COVERAGE_BUILD ?= $(BUILD)/coverage

coverage:
	BUILD=$(COVERAGE_BUILD) dv/coverage/run.sh $(UNIT_TESTS)

# Synthesis, the flow's floorplan repair and slow-corner timing, for the whole block and for each
# unit alone (every unit runs, and the target fails if any of them misses)
SYNTH_UNITS ?= sw_regs sw_out_fifo sw_front_end sw_interp sw_asym sw_detect sw_timing_loop sw_adeq \
  sw_viterbi sw_defect sw_framer sw_qmon

synth:
	syn/synth.sh $(TOP) $(TOP_LIST) $(BUILD)/syn/$(TOP)

synth-units:
	failed=0; for unit in $(SYNTH_UNITS); do \
	  list=$$(ls rtl/*/$$unit.f | head -n 1); \
	  syn/synth.sh $$unit $$list $(BUILD)/syn/$$unit || failed=1; \
	done; exit $$failed

# The flow's placement and post-placement repair, timed like synth-units, for the units that
# miss before placement
PLACE_UNITS ?= sw_interp sw_adeq sw_viterbi

synth-place:
	failed=0; for unit in $(PLACE_UNITS); do \
	  list=$$(ls rtl/*/$$unit.f | head -n 1); \
	  syn/place.sh $$unit $$list $(BUILD)/place/$$unit || failed=1; \
	done; exit $$failed

# Layout of each unit from one config and SDC (the block is past 40,000 cells)
PNR_UNITS ?= $(SYNTH_UNITS)

pnr:
	for unit in $(PNR_UNITS); do syn/pnr.sh $$unit $(BUILD)/pnr/$$unit || exit 1; done

model:
	$(PYTHON) -m pytest -q dv/model/tests

clean:
	rm -rf $(BUILD)

# The CI entry, as written in the README
ci: lint elab test model formal mutants coverage

# The test names, for scripts
print-tests:
	@echo $(UNIT_TESTS)
