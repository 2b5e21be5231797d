# Capture buffer control at 8 words, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_qmon_pkg.sv sw_sp_ram_model.sv sw_sp_ram.sv sw_qmon_capture.sv qmon_capture_prop.sv --top qmon_capture_prop
prep -top qmon_capture_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/qmon/sw_qmon_pkg.sv
../../../rtl/common/sw_sp_ram_model.sv
../../../rtl/common/sw_sp_ram.sv
../../../rtl/qmon/sw_qmon_capture.sv
qmon_capture_prop.sv
