# Register block unit tests

UNIT_TESTS += regs_directed

REGS_TB := dv/units/regs/tb_sw_regs.sv dv/units/regs/sw_regs_dpi.c

test-regs_directed:
	VSIM_FLAGS="-CFLAGS -I$(CURDIR)/sw/include" dv/scripts/vsim.sh $(BUILD)/regs_directed tb_sw_regs rtl/regs/sw_regs.f $(REGS_TB) -- +cases=dv/tests/cases/regs/directed.txt
