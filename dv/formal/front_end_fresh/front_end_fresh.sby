# Fresh flags of the whole front end after every restart, k-induction with depth 16
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_fe_round_sat.sv sw_fe_gain.sv sw_fe_decim.sv sw_fe_fir.sv sw_front_end.sv front_end_fresh_prop.sv --top front_end_fresh_prop
prep -top front_end_fresh_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/pkg/sw_pkg.sv
../../../rtl/include/sw_assert.svh
../../../rtl/front_end/sw_fe_round_sat.sv
../../../rtl/front_end/sw_fe_gain.sv
../../../rtl/front_end/sw_fe_decim.sv
../../../rtl/front_end/sw_fe_fir.sv
../../../rtl/front_end/sw_front_end.sv
front_end_fresh_prop.sv
