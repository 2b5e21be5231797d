+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/common/sw_sp_ram_model.sv
rtl/common/sw_sp_ram.sv
