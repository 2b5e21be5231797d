# Viterbi detector and detector select unit tests, vectors from the cases in dv/tests/cases/viterbi

VITERBI_TESTS := viterbi_clean_abba viterbi_clean_aba viterbi_noisy_abba viterbi_noisy_aba \
  viterbi_limits viterbi_freeze viterbi_reset viterbi_full_scale viterbi_switch viterbi_bubbles \
  viterbi_long viterbi_reinit
VITERBI_SEED ?= 1

UNIT_TESTS += $(VITERBI_TESTS)

.PHONY: $(addprefix test-,$(VITERBI_TESTS))

$(addprefix test-,$(VITERBI_TESTS)): test-viterbi_%:
	mkdir -p $(BUILD)/viterbi/$*
	python3 dv/units/viterbi/gen_vectors.py dv/tests/cases/viterbi/$*.txt $(BUILD)/viterbi/$* --seed $(VITERBI_SEED)
	dv/scripts/vsim.sh $(BUILD)/viterbi/$* tb_sw_viterbi dv/units/viterbi/tb.f dv/units/viterbi/tb_sw_viterbi.sv -- \
	  +name=viterbi_$* +stim=$(BUILD)/viterbi/$*/stim.txt +expect=$(BUILD)/viterbi/$*/expect.txt
