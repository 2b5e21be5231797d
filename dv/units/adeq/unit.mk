# Adaptive equalizer unit tests, vectors from the cases in dv/tests/cases/adeq

ADEQ_TESTS := adeq_converge_aba adeq_converge_abba adeq_freeze_leak adeq_limits adeq_bubbles \
  adeq_reset adeq_switch adeq_long adeq_reinit
ADEQ_SEED ?= 1

UNIT_TESTS += $(ADEQ_TESTS)

.PHONY: $(addprefix test-,$(ADEQ_TESTS))

$(addprefix test-,$(ADEQ_TESTS)): test-adeq_%:
	mkdir -p $(BUILD)/adeq/$*
	python3 dv/units/adeq/gen_vectors.py dv/tests/cases/adeq/$*.txt $(BUILD)/adeq/$* --seed $(ADEQ_SEED)
	dv/scripts/vsim.sh $(BUILD)/adeq/$* tb_sw_adeq rtl/adeq/sw_adeq.f dv/units/adeq/tb_sw_adeq.sv -- \
	  +name=adeq_$* +stim=$(BUILD)/adeq/$*/stim.txt +expect=$(BUILD)/adeq/$*/expect.txt
