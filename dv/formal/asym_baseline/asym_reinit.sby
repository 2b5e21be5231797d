# Baseline re-init request taken exactly once, at the first word at or past its index, by k-induction
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_asym_reinit.sv asym_reinit_prop.sv --top asym_reinit_prop
prep -top asym_reinit_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../common/reinit_start.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/asym/sw_asym_reinit.sv
asym_reinit_prop.sv
