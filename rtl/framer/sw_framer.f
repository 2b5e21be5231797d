+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/framer/sw_framer_pkg.sv
rtl/common/sw_cfg_shadow.sv
rtl/common/sw_flop_fifo.sv
rtl/common/sw_word_delay.sv
rtl/framer/sw_framer_copies.sv
rtl/framer/sw_framer_corr.sv
rtl/framer/sw_framer_ctrl.sv
rtl/framer/sw_framer_verdict.sv
rtl/framer/sw_framer_mark.sv
rtl/framer/sw_framer_packer.sv
rtl/framer/sw_framer.sv
