# Front-end unit tests, vectors generated at test time from fixed seeds

FE_TESTS := fe_clip fe_decim fe_fir fe_switch fe_reset
FE_SEED ?= 1

UNIT_TESTS += $(FE_TESTS)

.PHONY: $(addprefix test-,$(FE_TESTS))

$(addprefix test-,$(FE_TESTS)): test-%:
	mkdir -p $(BUILD)/front_end/$*
	python3 dv/units/front_end/gen_vectors.py $* --seed $(FE_SEED) --out $(BUILD)/front_end/$*
	dv/scripts/vsim.sh $(BUILD)/front_end/$* tb_sw_front_end rtl/front_end/sw_front_end.f \
	  dv/units/front_end/tb_sw_front_end.sv -- \
	  +name=$* +stim=$(BUILD)/front_end/$*/$*.stim +expect=$(BUILD)/front_end/$*/$*.exp
