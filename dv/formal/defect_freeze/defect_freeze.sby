# Defect freeze covers every defective word and its post-guard (up to 63 bits, free per word) and falls right after it, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_defect_pkg.sv sw_defect_mark.sv defect_freeze_prop.sv --top defect_freeze_prop
prep -top defect_freeze_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/defect/sw_defect_pkg.sv
../../../rtl/defect/sw_defect_mark.sv
defect_freeze_prop.sv
