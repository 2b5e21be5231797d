# Path-metric spread and survivor legality of the merged ACS at 2-bit branch metrics, by one-step induction
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_vit_pkg.sv sw_vit_merge.sv sw_vit_acs.sv vit_acs_prop.sv --top vit_acs_prop
prep -top vit_acs_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/viterbi/sw_vit_pkg.sv
../../../rtl/viterbi/sw_vit_merge.sv
../../../rtl/viterbi/sw_vit_acs.sv
vit_acs_prop.sv
