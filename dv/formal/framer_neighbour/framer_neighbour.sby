# Framing never starts on a correlator match with another match within the sync length,
# bounded at 12 clocks with the sync length at most 8
[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_framer_ctrl.sv framer_neighbour_prop.sv --top framer_neighbour_prop
prep -top framer_neighbour_prop

[files]
../../../rtl/include/sw_assert.svh
../common/framer_words.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/framer/sw_framer_ctrl.sv
framer_neighbour_prop.sv
