+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/lqc/sw_lqc_pkg.sv
rtl/common/sw_word_delay.sv
rtl/lqc/sw_lqc_window.sv
rtl/lqc/sw_lqc_judge.sv
rtl/lqc/sw_lqc.sv
