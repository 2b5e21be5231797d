# Asymmetry unit and limit equalizer tests, vectors from the cases in dv/tests/cases/asym

ASYM_TESTS := asym_positive asym_negative asym_dc_step asym_cross_step asym_cross_aba asym_cross_track \
  asym_sum_freq asym_limit asym_pinned asym_reset asym_reinit
ASYM_SEED ?= 1

UNIT_TESTS += $(ASYM_TESTS)

.PHONY: $(addprefix test-,$(ASYM_TESTS))

$(addprefix test-,$(ASYM_TESTS)): test-asym_%:
	mkdir -p $(BUILD)/asym/$*
	python3 dv/units/asym/gen_vectors.py dv/tests/cases/asym/$*.txt $(BUILD)/asym/$* --seed $(ASYM_SEED)
	dv/scripts/vsim.sh $(BUILD)/asym/$* tb_sw_asym rtl/asym/sw_asym.f dv/units/asym/tb_sw_asym.sv -- \
	  +name=asym_$* +stim=$(BUILD)/asym/$*/stim.txt +expect=$(BUILD)/asym/$*/expect.txt
