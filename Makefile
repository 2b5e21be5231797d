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

.PHONY: ci all lint elab test formal mutants coverage synth synth-units synth-place gate gate-units \
  pnr targets model defect-sweep targets-short-draws hold-spans clean

all: lint elab test

# Verilator -Wall and slang on every shipped file list
lint:
	dv/scripts/lint.sh $(RTL_LISTS)

# Yosys reads the whole design: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# Unit and top-level tests; known failures are listed in dv/known_failures.txt. When coverage
# or ci is among the goals, the one run of the suite is built with coverage in its own folder
# and make coverage only merges what the tests wrote.
COVERAGE_BUILD ?= $(BUILD)/coverage

ifneq ($(filter coverage ci,$(MAKECMDGOALS)),)
test: coverage-suite
	exit $$(cat $(COVERAGE_BUILD)/suite.result)
else
test: top-tb
	dv/scripts/run_suite.sh $(UNIT_TESTS)
endif

# The suite's status is kept for make test, so that make coverage still reports after a failure
.PHONY: coverage-suite
coverage-suite:
	mkdir -p $(COVERAGE_BUILD)
	rm -f $(COVERAGE_BUILD)/suite.result
	status=0; BUILD=$(COVERAGE_BUILD) COVERAGE_DIR=$(COVERAGE_BUILD)/data \
	  dv/scripts/run_suite.sh $(UNIT_TESTS) || status=$$?; \
	echo $$status >$(COVERAGE_BUILD)/suite.result

formal:
	dv/scripts/run_formal.sh $(FORMAL_JOBS)

mutants:
	dv/mutants/run.sh

# Line, branch and cover-point coverage over the passing tests of that run
coverage: coverage-suite
	BUILD=$(COVERAGE_BUILD) dv/coverage/run.sh $(UNIT_TESTS)

# Synthesis, the flow's floorplan repair and slow-corner timing, for the whole block and for each
# unit alone (every unit runs, and the target fails if any of them misses)
SYNTH_UNITS ?= sw_regs sw_out_fifo sw_front_end sw_interp sw_asym sw_detect sw_timing_loop sw_adeq \
  sw_viterbi sw_defect sw_framer sw_qmon sw_lqc

synth:
	syn/synth.sh $(TOP) $(TOP_LIST) $(BUILD)/syn/$(TOP)

synth-units:
	failed=0; for unit in $(SYNTH_UNITS); do \
	  list=$$(ls rtl/*/$$unit.f | head -n 1); \
	  syn/synth.sh $$unit $$list $(BUILD)/syn/$$unit || failed=1; \
	done; exit $$failed

# Gate-level checks on the netlists of make synth and make synth-units. The whole block runs
# the reset check from X in Icarus, then the register tests and a few stream tests of the
# top-level testbench on its netlist in Verilator; the units run the reset check alone, every
# unit runs, and the target fails if any of them fails.
GATE_UNITS ?= $(SYNTH_UNITS)
GATE_REG_TESTS ?= reg_reset reg_first_access reg_errors reg_switch_rules reg_irq_w1c
gate_netlist = $(BUILD)/syn/$(1)/results/ihp-sg13g2/$(1)/synth/1_2_yosys.v
GATE_NETLIST := $(call gate_netlist,$(TOP))
GATE_TB_DIR := $(BUILD)/gate/top_tb
GATE_CASES := $(BUILD)/gate/cases
GATE_RUN := dv/gate/run_gate.sh test $(GATE_NETLIST) $(GATE_TB_DIR)

# Stream test on the netlist: name, row, scenario, seed, bits, testbench plusargs, and
# "measure" to measure the case's targets as well
gate_stream = { $(TOP_GEN) --scenario $(3) --row $(2) --seed $(4) --bits $(5) \
  --out $(GATE_CASES)/$(1) >/dev/null && \
  $(GATE_RUN) gate_$(1) +case=$(GATE_CASES)/$(1) +seed=$(4) $(6) \
  $(if $(7),&& $(TOP_MEASURE) $(GATE_CASES)/$(1)); } || failed=1

gate:
	failed=0; \
	dv/gate/run_gate.sh reset $(TOP) $(GATE_NETLIST) $(BUILD)/gate/$(TOP) || failed=1; \
	for test in $(GATE_REG_TESTS); do \
	  $(GATE_RUN) gate_top_$$test +regtest=$$test || failed=1; \
	done; \
	$(call gate_stream,top_bd4_clean,BD4,clean,8,20000,); \
	$(call gate_stream,top_backpressure,ARC,clean,12,20000,+ready_pct=30); \
	$(call gate_stream,top_switch_frame,DVD4,switch_frame,15,30000,); \
	$(call gate_stream,top_vit_bd2_noisy,BD2,vit_noisy,42,20000,+max_clocks=4000000 +ready_pct=40,measure); \
	$(call gate_stream,top_dropout_BD2,BD2,dropout,52,20000,+max_clocks=4000000,measure); \
	{ $(TOP_GEN) --scenario clean --row BD4 --seed 19 --bits 12000 \
	    --out $(GATE_CASES)/top_reset_traffic_a >/dev/null && \
	  $(TOP_GEN) --scenario clean --row DVD8 --seed 20 --bits 12000 \
	    --out $(GATE_CASES)/top_reset_traffic_b >/dev/null && \
	  $(GATE_RUN) gate_top_reset_traffic +case=$(GATE_CASES)/top_reset_traffic_a \
	    +case2=$(GATE_CASES)/top_reset_traffic_b +reset_at=2500 +seed=19; } || failed=1; \
	exit $$failed

gate-units:
	failed=0; for unit in $(GATE_UNITS); do \
	  dv/gate/run_gate.sh reset $$unit $(call gate_netlist,$$unit) $(BUILD)/gate/$$unit || failed=1; \
	done; exit $$failed

# The flow's placement and post-placement repair, timed like synth-units, for the units that
# miss before placement
PLACE_UNITS ?= sw_interp sw_adeq sw_viterbi

synth-place:
	failed=0; for unit in $(PLACE_UNITS); do \
	  list=$$(ls rtl/*/$$unit.f | head -n 1); \
	  syn/place.sh $$unit $$list $(BUILD)/place/$$unit || failed=1; \
	done; exit $$failed

# Layout of each unit from one config and SDC (the block is past 40,000 cells). PNR_JOBS
# layouts run at once, largest first, each with its share of the cores; every unit runs, and
# the target fails if any of them misses.
PNR_UNITS ?= sw_viterbi sw_adeq sw_front_end sw_interp sw_framer sw_regs sw_timing_loop \
  sw_lqc sw_qmon sw_asym sw_defect sw_detect sw_out_fifo
PNR_JOBS ?= 2
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))

pnr:
	mkdir -p $(BUILD)/pnr
	printf '%s\n' $(PNR_UNITS) | NUM_CORES=$(PNR_CORES) xargs -P $(PNR_JOBS) -I '{}' \
	  sh -c 'syn/pnr.sh {} $(BUILD)/pnr/{} >$(BUILD)/pnr/{}.out 2>&1; status=$$?; cat $(BUILD)/pnr/{}.out; exit $$status' \
	  || { echo "FAIL pnr: see the lines above"; exit 1; }
	@missing="$(filter-out $(PNR_UNITS),$(SYNTH_UNITS))"; \
	  if [ -n "$$missing" ]; then echo "FAIL pnr: not laid out: $$missing"; exit 1; fi
	@echo "PASS pnr: $(words $(PNR_UNITS)) units"

model:
	$(PYTHON) -m pytest -q dv/model/tests

# Defects seen and unflagged wrong bits inside them, on the model at each row's operating
# point and 3 dB above it, the envelope statistics behind the defect levels, and the short
# defects and false starts of the word test
defect-sweep:
	cd dv/model && $(PYTHON) defect_sweep.py --stress dropout bright --step 0
	cd dv/model && $(PYTHON) defect_sweep.py --stress dropout bright --step 3
	cd dv/model && $(PYTHON) defect_sweep.py --envelopes
	cd dv/model && $(PYTHON) defect_sweep.py --clean --seeds 2 --first-seed 30 \
	  --rows CD1 CD8 CD24 DVD1 DVD4 DVD8 BD1 BD2 BD4 ARC
	cd dv/model && $(PYTHON) defect_sweep.py --short
	cd dv/model && $(PYTHON) defect_sweep.py --train --seeds 1

# Streams of the reported short defects (lifts on BD4 and CD24, drawn and over space runs,
# archive dropouts abrupt and with ramps) and command switches to the same row on clean
# DVD4, 100 per kind, on the model
targets-short-draws:
	cd dv/model && $(PYTHON) defect_sweep.py --short-draws --seeds 100 --first-seed 1

# Held span of 500-bit defects on every row from both offsets, with either detector, against
# the recommended hold limit
hold-spans:
	cd dv/model && $(PYTHON) defect_sweep.py --hold --seeds 8 --first-seed 1

clean:
	rm -rf $(BUILD)

# The CI entry, as written in the README
ci: lint elab test model formal mutants coverage

# The test names, for scripts
print-tests:
	@echo $(UNIT_TESTS)
