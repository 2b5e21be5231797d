# Defect detector unit tests, vectors from the cases in dv/tests/cases/defect

DEFECT_TESTS := defect_dropout defect_bright defect_sync defect_back defect_long defect_guard_max \
  defect_reset defect_switch defect_guard_switch defect_noise_band defect_lanes defect_latency \
  defect_short defect_word defect_word_boundary defect_word_gate defect_word_reset defect_word_off \
  defect_word_flat defect_word_crossing defect_word_hold defect_word_tail defect_word_settle \
  defect_word_restart defect_word_train
DEFECT_SEED ?= 1

# Corners of the noise gate and of the words after a reset
DEFECT_TESTS += defect_word_gate_edges

UNIT_TESTS += $(DEFECT_TESTS)

.PHONY: $(addprefix test-,$(DEFECT_TESTS))

$(addprefix test-,$(DEFECT_TESTS)): test-defect_%:
	mkdir -p $(BUILD)/defect/$*
	python3 dv/units/defect/gen_vectors.py dv/tests/cases/defect/$*.txt $(BUILD)/defect/$* --seed $(DEFECT_SEED)
	dv/scripts/vsim.sh $(BUILD)/defect/$* tb_sw_defect rtl/defect/sw_defect.f dv/units/defect/tb_sw_defect.sv -- \
	  +name=defect_$* +stim=$(BUILD)/defect/$*/stim.txt +expect=$(BUILD)/defect/$*/expect.txt
