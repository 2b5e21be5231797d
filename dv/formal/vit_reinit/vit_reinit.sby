# Level re-init request taken exactly once, at the first word at or past its index, by k-induction
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_vit_reinit.sv vit_reinit_prop.sv --top vit_reinit_prop
prep -top vit_reinit_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../common/reinit_start.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/viterbi/sw_vit_reinit.sv
vit_reinit_prop.sv
