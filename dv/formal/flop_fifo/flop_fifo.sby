# Order, loss and fill of the flop FIFO at depth 4, unbounded by k-induction
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_flop_fifo.sv flop_fifo_prop.sv --top flop_fifo_prop
prep -top flop_fifo_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/common/sw_flop_fifo.sv
flop_fifo_prop.sv
