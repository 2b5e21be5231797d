# Unconfirmed packets leave erased, bounded at 20 clocks
[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_flop_fifo.sv sw_framer_mark.sv framer_mark_prop.sv --top framer_mark_prop
prep -top framer_mark_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/common/sw_flop_fifo.sv
../../../rtl/framer/sw_framer_mark.sv
framer_mark_prop.sv
