+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/viterbi/sw_vit_pkg.sv
rtl/viterbi/sw_vit_branch.sv
rtl/viterbi/sw_vit_merge.sv
rtl/viterbi/sw_vit_acs.sv
rtl/viterbi/sw_vit_readout.sv
rtl/viterbi/sw_vit_levels.sv
rtl/viterbi/sw_vit_reinit.sv
rtl/viterbi/sw_viterbi.sv
