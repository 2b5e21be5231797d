+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/regs/sw_regs_counter.sv
rtl/regs/sw_regs.sv
