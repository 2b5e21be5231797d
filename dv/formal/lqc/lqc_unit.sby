# Clamps of the lock-quality check on free mode entries, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_lqc_pkg.sv sw_word_delay.sv sw_lqc_window.sv sw_lqc_judge.sv sw_lqc.sv lqc_unit_prop.sv --top lqc_unit_prop
prep -top lqc_unit_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/lqc/sw_lqc_pkg.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/lqc/sw_lqc_window.sv
../../../rtl/lqc/sw_lqc_judge.sv
../../../rtl/lqc/sw_lqc.sv
lqc_unit_prop.sv
