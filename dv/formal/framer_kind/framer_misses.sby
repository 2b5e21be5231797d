# A holding word while framed keeps the miss count unless it accepts a held sync, which sets it to 0, for any frame entry, unbounded by k-induction (depth 3)
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_framer_ctrl.sv framer_misses_prop.sv --top framer_misses_prop
prep -top framer_misses_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../common/framer_words.svh
../common/framer_ctrl_alone.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/framer/sw_framer_ctrl.sv
framer_misses_prop.sv
