+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/asym/sw_asym_pkg.sv
rtl/asym/sw_asym_reinit.sv
rtl/asym/sw_asym_baseline.sv
rtl/asym/sw_asym_limit.sv
rtl/asym/sw_asym.sv
