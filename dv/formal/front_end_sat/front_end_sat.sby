# Saturation of the gain stage and the FIR output, combinational (depth 1)
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_fe_round_sat.sv sw_fe_gain.sv front_end_sat_prop.sv --top front_end_sat_prop
prep -top front_end_sat_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/pkg/sw_pkg.sv
../../../rtl/front_end/sw_fe_round_sat.sv
../../../rtl/front_end/sw_fe_gain.sv
front_end_sat_prop.sv
