# Safe settings of the mode entries: clamped fields stay in range and no load takes an
# entry that breaks a joint rule, unbounded by k-induction (depth 3)
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_regs_counter.sv sw_regs.sv regs_safe_prop.sv --top regs_safe_prop
prep -top regs_safe_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/regs/sw_regs_counter.sv
../../../rtl/regs/sw_regs.sv
regs_safe_prop.sv
