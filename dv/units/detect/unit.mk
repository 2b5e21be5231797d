# Threshold detector unit tests, vectors from the cases in dv/tests/cases/detect

DETECT_TESTS := detect_straddle_d1 detect_straddle_d2 detect_rule_a detect_rules detect_switch \
  detect_reset detect_bubbles detect_long
DETECT_SEED ?= 1

UNIT_TESTS += $(DETECT_TESTS)

.PHONY: $(addprefix test-,$(DETECT_TESTS))

$(addprefix test-,$(DETECT_TESTS)): test-detect_%:
	mkdir -p $(BUILD)/detect/$*
	python3 dv/units/detect/gen_vectors.py dv/tests/cases/detect/$*.txt $(BUILD)/detect/$* --seed $(DETECT_SEED)
	dv/scripts/vsim.sh $(BUILD)/detect/$* tb_sw_detect rtl/detect/sw_detect.f dv/units/detect/tb_sw_detect.sv -- \
	  +name=detect_$* +stim=$(BUILD)/detect/$*/stim.txt +expect=$(BUILD)/detect/$*/expect.txt
