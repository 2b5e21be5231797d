# Framer unit tests, vectors generated at test time from fixed seeds

FRAMER_TESTS := framer_tol framer_polarity framer_flywheel framer_slip framer_acq \
  framer_defect framer_bigslip framer_switch framer_latearm framer_reset framer_random \
  framer_short
FRAMER_TESTS += framer_highindex framer_rearm
FRAMER_TESTS += framer_neighbour framer_runs framer_hold
FRAMER_TESTS += framer_falsematch framer_confirm framer_verdict framer_window255
FRAMER_TESTS += framer_flush framer_misalign framer_ambiguous
FRAMER_TESTS += framer_holdmiss framer_holdwindow framer_holdsync framer_acqframe
FRAMER_SEED ?= 1

UNIT_TESTS += $(FRAMER_TESTS)

.PHONY: $(addprefix test-,$(FRAMER_TESTS))

$(addprefix test-,$(FRAMER_TESTS)): test-%:
	mkdir -p $(BUILD)/framer/$*
	python3 dv/units/framer/gen_vectors.py $* --seed $(FRAMER_SEED) --out $(BUILD)/framer/$*
	dv/scripts/vsim.sh $(BUILD)/framer/$* tb_sw_framer rtl/framer/sw_framer.f \
	  dv/units/framer/tb_sw_framer.sv -- +name=$* +dir=$(BUILD)/framer/$*
