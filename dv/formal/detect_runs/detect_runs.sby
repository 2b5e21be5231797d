# Run-length guarantees of the RLL corrector, unbounded (abc pdr)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_detect_pkg.sv sw_word_delay.sv sw_detect_slicer.sv sw_detect_runs.sv sw_detect.sv detect_runs_prop.sv --top detect_runs_prop
prep -top detect_runs_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/detect/sw_detect_pkg.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/detect/sw_detect_slicer.sv
../../../rtl/detect/sw_detect_runs.sv
../../../rtl/detect/sw_detect.sv
detect_runs_prop.sv
