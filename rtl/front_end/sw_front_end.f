+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/front_end/sw_fe_round_sat.sv
rtl/front_end/sw_fe_gain.sv
rtl/front_end/sw_fe_decim.sv
rtl/front_end/sw_fe_fir.sv
rtl/front_end/sw_front_end.sv
