+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/timing/sw_tl_pkg.sv
rtl/timing/sw_tl_detector.sv
rtl/timing/sw_tl_lock_fsm.sv
rtl/timing/sw_tl_filter.sv
rtl/timing/sw_timing_loop.sv
