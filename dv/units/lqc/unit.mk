# Lock-quality check unit tests, vectors generated at test time from fixed seeds

LQC_CASES := clean mean msq phase viol settle loss defect defect_guard reset switch burst crossing escalate \
  offset random
LQC_TESTS := $(addprefix lqc_,$(LQC_CASES))
LQC_SEED ?= 1

UNIT_TESTS += $(LQC_TESTS)

.PHONY: $(addprefix test-,$(LQC_TESTS))

$(addprefix test-,$(LQC_TESTS)): test-lqc_%:
	mkdir -p $(BUILD)/lqc/$*
	python3 dv/units/lqc/gen_vectors.py $* --seed $(LQC_SEED) --out $(BUILD)/lqc/$*
	dv/scripts/vsim.sh $(BUILD)/lqc/$* tb_sw_lqc rtl/lqc/sw_lqc.f dv/units/lqc/tb_sw_lqc.sv -- \
	  +name=lqc_$* +stim=$(BUILD)/lqc/$*/stim.txt +expect=$(BUILD)/lqc/$*/expect.txt
