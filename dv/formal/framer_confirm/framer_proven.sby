# A frame closes clean only after a proven start and exactly one frame later at a sync
# without a neighbour, with free word kinds, bounded at 20 clocks with the sync length at most
# 8, a window of at most 4 and fixed frames of 24 to 40 bits
[options]
mode bmc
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
