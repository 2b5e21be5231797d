# Timing-loop unit tests, vectors generated at test time from fixed seeds

TL_CASES := hold hold_limit acq_hold loss lock slip fd2 switch random
TL_TESTS := $(addprefix timing_loop_,$(TL_CASES))
TL_SEED ?= 1

UNIT_TESTS += $(TL_TESTS)

.PHONY: $(addprefix test-,$(TL_TESTS))

$(addprefix test-,$(TL_TESTS)): test-timing_loop_%:
	mkdir -p build/timing_loop/$*
	python3 dv/units/timing_loop/gen_vectors.py $* --seed $(TL_SEED) --out build/timing_loop/$*
	dv/scripts/vsim.sh build/timing_loop/$* tb_sw_timing_loop rtl/timing/sw_timing_loop.f \
	  dv/units/timing_loop/tb_sw_timing_loop.sv -- \
	  +name=timing_loop_$* +stim=build/timing_loop/$*/stim.txt +expect=build/timing_loop/$*/expect.txt
