# Defect flags against the hysteresis rule of the unit page, on the envelopes of free words
# and free mode fields, unbounded by k-induction (depth 8)
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_defect_pkg.sv sw_defect_env.sv defect_hyst_prop.sv --top defect_hyst_prop
prep -top defect_hyst_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/defect/sw_defect_pkg.sv
../../../rtl/defect/sw_defect_env.sv
defect_hyst_prop.sv
