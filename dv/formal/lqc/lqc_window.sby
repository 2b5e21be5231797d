# Window bookkeeping of the lock-quality check on free words, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_lqc_pkg.sv sw_lqc_window.sv lqc_window_prop.sv --top lqc_window_prop
prep -top lqc_window_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/lqc/sw_lqc_pkg.sv
../../../rtl/lqc/sw_lqc_window.sv
lqc_window_prop.sv
