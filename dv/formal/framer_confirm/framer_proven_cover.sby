# Reach a clean close, and a framing start from a match in acquisition words, within 20 clocks
[options]
mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_framer_ctrl.sv framer_proven_prop.sv --top framer_proven_prop
prep -top framer_proven_prop

[files]
../../../rtl/include/sw_assert.svh
../common/framer_words.svh
../common/framer_ctrl_alone.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/framer/sw_framer_ctrl.sv
framer_proven_prop.sv
