# Verdict rules of the lock-quality check's judge on free window sums, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_lqc_pkg.sv sw_lqc_judge.sv lqc_judge_prop.sv --top lqc_judge_prop
prep -top lqc_judge_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/lqc/sw_lqc_pkg.sv
../../../rtl/lqc/sw_lqc_judge.sv
lqc_judge_prop.sv
