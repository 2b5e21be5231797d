# Output FIFO unit tests

UNIT_TESTS += out_fifo_directed out_fifo_random

OUT_FIFO_TB := dv/units/out_fifo/sw_out_fifo_track_sva.sv dv/units/out_fifo/tb_sw_out_fifo.sv

test-out_fifo_directed:
	dv/scripts/vsim.sh $(BUILD)/out_fifo_directed tb_sw_out_fifo rtl/output/sw_out_fifo.f $(OUT_FIFO_TB) -- +cases=dv/tests/cases/out_fifo/directed.txt

test-out_fifo_random:
	mkdir -p $(BUILD)/out_fifo_random
	$(PYTHON) dv/units/out_fifo/gen_fifo_cases.py --scenario random --seed 3 --clocks 40000 --out $(BUILD)/out_fifo_random/random.txt
	dv/scripts/vsim.sh $(BUILD)/out_fifo_random tb_sw_out_fifo rtl/output/sw_out_fifo.f $(OUT_FIFO_TB) -- +cases=$(BUILD)/out_fifo_random/random.txt
