# Compactor count, order, value and occupancy of an arbitrary chosen sample, k-induction
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_interp_compactor.sv compactor_prop.sv --top compactor_prop
prep -top compactor_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/pkg/sw_pkg.sv
../../../rtl/include/sw_assert.svh
../../../rtl/interp/sw_interp_compactor.sv
compactor_prop.sv
