# Decimator count conservation, k-induction with depth 12
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_fe_decim.sv front_end_decim_prop.sv --top front_end_decim_prop
prep -top front_end_decim_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/pkg/sw_pkg.sv
../../../rtl/include/sw_assert.svh
../../../rtl/front_end/sw_fe_decim.sv
front_end_decim_prop.sv
