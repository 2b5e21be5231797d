# Lock state machine HOLD exit bound, return to TRACK, PHASE_ACQ bound from entry or the last stage-2 step and no loss of lock from acquisition, hold_limit up to 16 and phase_lock_words up to 15, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_tl_pkg.sv sw_tl_lock_fsm.sv lock_fsm_prop.sv --top lock_fsm_prop
prep -top lock_fsm_prop

[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/timing/sw_tl_pkg.sv
../../../rtl/timing/sw_tl_lock_fsm.sv
lock_fsm_prop.sv
