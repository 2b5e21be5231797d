# Every accepted word reaches the framing state with the class of the kind that came with it, a word without a kind as an acquisition word, unbounded by k-induction (depth 5)
[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_framer_pkg.sv sw_cfg_shadow.sv sw_flop_fifo.sv sw_word_delay.sv sw_framer_copies.sv sw_framer_corr.sv sw_framer_ctrl.sv sw_framer_verdict.sv sw_framer_mark.sv sw_framer_packer.sv sw_framer.sv framer_kind_prop.sv --top framer_kind_prop
prep -top framer_kind_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/framer/sw_framer_pkg.sv
../../../rtl/common/sw_cfg_shadow.sv
../../../rtl/common/sw_flop_fifo.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/framer/sw_framer_copies.sv
../../../rtl/framer/sw_framer_corr.sv
../../../rtl/framer/sw_framer_ctrl.sv
../../../rtl/framer/sw_framer_verdict.sv
../../../rtl/framer/sw_framer_mark.sv
../../../rtl/framer/sw_framer_packer.sv
../../../rtl/framer/sw_framer.sv
framer_kind_prop.sv
