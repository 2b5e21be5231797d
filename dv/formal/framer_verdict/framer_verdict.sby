# Verdict coverage on a queue of 4, bounded at 12 clocks
[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_flop_fifo.sv sw_framer_verdict.sv framer_verdict_prop.sv --top framer_verdict_prop
prep -top framer_verdict_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/common/sw_flop_fifo.sv
../../../rtl/framer/sw_framer_verdict.sv
framer_verdict_prop.sv
