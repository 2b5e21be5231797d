# Front-end unit tests, vectors generated at test time from fixed seeds

FE_TESTS := fe_clip fe_decim fe_fir fe_switch fe_reset
FE_SEED ?= 1

UNIT_TESTS += $(FE_TESTS)

.PHONY: $(addprefix test-,$(FE_TESTS))

$(addprefix test-,$(FE_TESTS)): test-%:
	mkdir -p build/front_end/$*
	python3 dv/units/front_end/gen_vectors.py $* --seed $(FE_SEED) --out build/front_end/$*
	dv/scripts/vsim.sh build/front_end/$* tb_sw_front_end rtl/front_end/sw_front_end.f \
	  dv/units/front_end/tb_sw_front_end.sv -- \
	  +name=$* +stim=build/front_end/$*/$*.stim +exp=build/front_end/$*/$*.exp
