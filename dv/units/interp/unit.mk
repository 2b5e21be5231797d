# Interpolator unit tests, vectors generated at test time from fixed seeds

INTERP_TESTS := interp_burst interp_rates interp_kick interp_switch interp_reset
INTERP_SEED ?= 1

UNIT_TESTS += $(INTERP_TESTS)

.PHONY: $(addprefix test-,$(INTERP_TESTS))

$(addprefix test-,$(INTERP_TESTS)): test-%:
	mkdir -p $(BUILD)/interp/$*
	python3 dv/units/interp/gen_vectors.py $* --seed $(INTERP_SEED) --out $(BUILD)/interp/$*
	dv/scripts/vsim.sh $(BUILD)/interp/$* tb_sw_interp rtl/interp/sw_interp.f \
	  dv/units/interp/tb_sw_interp.sv -- \
	  +name=$* +stim=$(BUILD)/interp/$*/$*.stim +expect=$(BUILD)/interp/$*/$*.exp
