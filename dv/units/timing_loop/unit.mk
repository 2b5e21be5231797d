# Timing-loop unit tests, vectors generated at test time from fixed seeds

TL_CASES := hold hold_limit acq_hold loss loss_defect lock lock_fd2 retry slip fd2 switch phase acq_restart \
  acq_defect acq_slow acq_expired offset random
TL_TESTS := $(addprefix timing_loop_,$(TL_CASES))
TL_SEED ?= 1

UNIT_TESTS += $(TL_TESTS)

.PHONY: $(addprefix test-,$(TL_TESTS))

$(addprefix test-,$(TL_TESTS)): test-timing_loop_%:
	mkdir -p $(BUILD)/timing_loop/$*
	python3 dv/units/timing_loop/gen_vectors.py $* --seed $(TL_SEED) --out $(BUILD)/timing_loop/$*
	dv/scripts/vsim.sh $(BUILD)/timing_loop/$* tb_sw_timing_loop rtl/timing/sw_timing_loop.f \
	  dv/units/timing_loop/tb_sw_timing_loop.sv -- \
	  +name=timing_loop_$* +stim=$(BUILD)/timing_loop/$*/stim.txt +expect=$(BUILD)/timing_loop/$*/expect.txt
