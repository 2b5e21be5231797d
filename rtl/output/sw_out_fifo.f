+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/output/sw_out_fifo.sv
