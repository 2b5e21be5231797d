# Interpolator unit tests, vectors generated at test time from fixed seeds

INTERP_TESTS := interp_burst interp_rates interp_switch interp_reset
INTERP_SEED ?= 1

UNIT_TESTS += $(INTERP_TESTS) interp_recip

.PHONY: $(addprefix test-,$(INTERP_TESTS)) test-interp_recip

$(addprefix test-,$(INTERP_TESTS)): test-%:
	mkdir -p $(BUILD)/interp/$*
	python3 dv/units/interp/gen_vectors.py $* --seed $(INTERP_SEED) --out $(BUILD)/interp/$*
	dv/scripts/vsim.sh $(BUILD)/interp/$* tb_sw_interp rtl/interp/sw_interp.f \
	  dv/units/interp/tb_sw_interp.sv -- \
	  +name=$* +stim=$(BUILD)/interp/$*/$*.stim +exp=$(BUILD)/interp/$*/$*.exp

test-interp_recip:
	dv/scripts/vsim.sh $(BUILD)/interp/interp_recip tb_sw_interp_recip rtl/interp/sw_interp.f \
	  dv/units/interp/tb_sw_interp_recip.sv --
