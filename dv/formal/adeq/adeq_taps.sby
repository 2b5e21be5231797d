# Tap register of the equalizer: no wrap, freeze, restart and soft reset, unbounded by k-induction (each property is 1-inductive)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_adeq_pkg.sv sw_adeq_update.sv adeq_taps_prop.sv --top adeq_taps_prop
prep -top adeq_taps_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/adeq/sw_adeq_pkg.sv
../../../rtl/adeq/sw_adeq_update.sv
adeq_taps_prop.sv
