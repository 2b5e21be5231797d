# Packer conservation and order at 8-bit words and a 24-bit queue, bounded at 9 clocks
# (up to 24 input bits reach the output within the bound)
[options]
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_flop_fifo.sv sw_framer_packer.sv packer_prop.sv --top packer_prop
prep -top packer_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/common/sw_flop_fifo.sv
../../../rtl/framer/sw_framer_packer.sv
packer_prop.sv
