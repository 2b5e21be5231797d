# Framer working copies switch only at the tagged word or on a load, unbounded by
# k-induction (depth 4)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_cfg_shadow.sv sw_framer_copies.sv framer_shadow_prop.sv --top framer_shadow_prop
prep -top framer_shadow_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/common/sw_cfg_shadow.sv
../../../rtl/framer/sw_framer_copies.sv
framer_shadow_prop.sv
