# Confirmation only by a sync at d = 0, frame errors by the record table and no clean close
# at a sync with a neighbour, bounded at
# 16 clocks with the sync length at most 8, a window of at most 4 and frames of 24 to 40 bits
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_framer_ctrl.sv framer_confirm_prop.sv --top framer_confirm_prop
prep -top framer_confirm_prop

[files]
../../../rtl/include/sw_assert.svh
../common/framer_words.svh
../common/framer_ctrl_alone.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/framer/sw_framer_ctrl.sv
framer_confirm_prop.sv
