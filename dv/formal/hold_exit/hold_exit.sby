# The defect detector drives the lock state machine as at the top level, and HOLD is left 6 clocks after the clean word ceil(Rs / 4) + 1 with Rs the guard its stop owes, post-guard up to 63, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_tl_pkg.sv sw_defect_pkg.sv sw_word_delay.sv sw_defect_env.sv sw_defect_mark.sv sw_defect.sv sw_tl_detector.sv sw_tl_lock_fsm.sv sw_tl_verdict_queue.sv sw_tl_filter.sv sw_timing_loop.sv hold_exit_prop.sv --top hold_exit_prop
prep -top hold_exit_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/timing/sw_tl_pkg.sv
../../../rtl/defect/sw_defect_pkg.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/defect/sw_defect_env.sv
../../../rtl/defect/sw_defect_mark.sv
../../../rtl/defect/sw_defect.sv
../../../rtl/timing/sw_tl_detector.sv
../../../rtl/timing/sw_tl_lock_fsm.sv
../../../rtl/timing/sw_tl_verdict_queue.sv
../../../rtl/timing/sw_tl_filter.sv
../../../rtl/timing/sw_timing_loop.sv
hold_exit_prop.sv
