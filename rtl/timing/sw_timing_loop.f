+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/timing/sw_tl_pkg.sv
rtl/timing/sw_tl_detector.sv
rtl/common/sw_word_delay.sv
rtl/timing/sw_tl_lock_fsm.sv
rtl/timing/sw_tl_verdict_queue.sv
rtl/timing/sw_tl_filter.sv
rtl/timing/sw_timing_loop.sv
