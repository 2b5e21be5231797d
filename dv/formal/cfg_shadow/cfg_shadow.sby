# Working-copy register load rules, unbounded by k-induction (depth 4)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_cfg_shadow.sv cfg_shadow_prop.sv --top cfg_shadow_prop
prep -top cfg_shadow_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/common/sw_cfg_shadow.sv
cfg_shadow_prop.sv
