# Burst rule of the lock-quality check's window stage against a 32-bit reference, bounded at
# 12 clocks (about four words with the two-clock pipeline and free valids)
[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DLQC_BURST -I . sw_pkg.sv sw_lqc_pkg.sv sw_lqc_window.sv lqc_window_prop.sv --top lqc_window_prop
prep -top lqc_window_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/lqc/sw_lqc_pkg.sv
../../../rtl/lqc/sw_lqc_window.sv
lqc_window_prop.sv
