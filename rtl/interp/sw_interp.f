+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/interp/sw_interp_period.sv
rtl/interp/sw_interp_nco.sv
rtl/interp/sw_interp_farrow.sv
rtl/interp/sw_interp_compactor.sv
rtl/interp/sw_interp.sv
