# Single-port RAM wrapper test

UNIT_TESTS += sp_ram_random

test-sp_ram_random:
	dv/scripts/vsim.sh $(BUILD)/sp_ram_random tb_sw_sp_ram rtl/common/sw_sp_ram.f dv/units/sp_ram/tb_sw_sp_ram.sv -- +seed=1
