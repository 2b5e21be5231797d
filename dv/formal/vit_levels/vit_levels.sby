# Accumulator bound, one-LSB level steps, freeze, and the table after a load or re-init, by induction
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_vit_pkg.sv sw_vit_levels.sv vit_levels_prop.sv --top vit_levels_prop
prep -top vit_levels_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/viterbi/sw_vit_pkg.sv
../../../rtl/viterbi/sw_vit_levels.sv
vit_levels_prop.sv
