# Taps re-init of the whole equalizer: applied exactly at its word, initial taps after it, k-induction
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_adeq_pkg.sv sw_adeq_fir.sv sw_adeq_error.sv sw_adeq_update.sv sw_adeq.sv adeq_reinit_prop.sv --top adeq_reinit_prop
prep -top adeq_reinit_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/adeq/sw_adeq_pkg.sv
../../../rtl/adeq/sw_adeq_fir.sv
../../../rtl/adeq/sw_adeq_error.sv
../../../rtl/adeq/sw_adeq_update.sv
../../../rtl/adeq/sw_adeq.sv
adeq_reinit_prop.sv
