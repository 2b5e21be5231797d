# Reach a held sync accepted in a holding word after a missed sync, and a sync inserted in a holding word right after tracking words, with the miss property asserted along the way, frames of 16 to 24 bits and a window of at most 2, within 24 clocks
[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DSHORT_FRAMES -I . sw_pkg.sv sw_framer_pkg.sv sw_framer_ctrl.sv framer_misses_prop.sv --top framer_misses_prop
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
