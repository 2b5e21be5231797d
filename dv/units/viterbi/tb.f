-f rtl/viterbi/sw_viterbi.f
rtl/top/sw_detect_select.sv
