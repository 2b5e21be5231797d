# Quality monitor unit tests, vectors from the cases in dv/tests/cases/qmon

QMON_TESTS := qmon_tap_adc qmon_tap_fe qmon_tap_interp qmon_tap_eq qmon_tap_decisions \
  qmon_pre_counts qmon_stop qmon_window qmon_hist_clean qmon_hist_noisy qmon_averages \
  qmon_reset qmon_regs
QMON_NARROW_TESTS := qmon_hist_saturate
QMON_SEED ?= 1

UNIT_TESTS += $(QMON_TESTS) $(QMON_NARROW_TESTS)

.PHONY: $(addprefix test-,$(QMON_TESTS) $(QMON_NARROW_TESTS))

$(addprefix test-,$(QMON_TESTS)): test-qmon_%:
	mkdir -p $(BUILD)/qmon/$*
	python3 dv/units/qmon/gen_vectors.py dv/tests/cases/qmon/$*.txt $(BUILD)/qmon/$* --seed $(QMON_SEED)
	dv/scripts/vsim.sh $(BUILD)/qmon/$* tb_sw_qmon rtl/qmon/sw_qmon.f dv/units/qmon/tb_sw_qmon.sv -- \
	  +name=qmon_$* +stim=$(BUILD)/qmon/$*/stim.txt +expect=$(BUILD)/qmon/$*/expect.txt

# Histogram bins of 4 bits, so that saturation is reached in simulation
$(addprefix test-,$(QMON_NARROW_TESTS)): test-qmon_%:
	mkdir -p $(BUILD)/qmon/$*
	python3 dv/units/qmon/gen_vectors.py dv/tests/cases/qmon/$*.txt $(BUILD)/qmon/$* --seed $(QMON_SEED) \
	  --bin-width 4
	VSIM_FLAGS="$(VSIM_FLAGS) -GBIN_COUNT_W=4" dv/scripts/vsim.sh $(BUILD)/qmon/$* tb_sw_qmon \
	  rtl/qmon/sw_qmon.f dv/units/qmon/tb_sw_qmon.sv -- \
	  +name=qmon_$* +stim=$(BUILD)/qmon/$*/stim.txt +expect=$(BUILD)/qmon/$*/expect.txt
