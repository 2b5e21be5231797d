+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/adeq/sw_adeq_pkg.sv
rtl/adeq/sw_adeq_fir.sv
rtl/adeq/sw_adeq_error.sv
rtl/adeq/sw_adeq_update.sv
rtl/adeq/sw_adeq.sv
