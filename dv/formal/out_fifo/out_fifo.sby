# Output FIFO order, loss, duplication and stall stability on a 4-entry instance, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_out_fifo.sv sw_out_fifo_track_sva.sv out_fifo_prop.sv --top out_fifo_prop
prep -top out_fifo_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/output/sw_out_fifo.sv
../../units/out_fifo/sw_out_fifo_track_sva.sv
out_fifo_prop.sv
