# Error queue in step with the words and the output latency of the whole equalizer, unbounded by PDR
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_adeq_pkg.sv sw_adeq_fir.sv sw_adeq_error.sv sw_adeq_update.sv sw_adeq.sv adeq_queue_prop.sv --top adeq_queue_prop
prep -top adeq_queue_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/adeq/sw_adeq_pkg.sv
../../../rtl/adeq/sw_adeq_fir.sv
../../../rtl/adeq/sw_adeq_error.sv
../../../rtl/adeq/sw_adeq_update.sv
../../../rtl/adeq/sw_adeq.sv
adeq_queue_prop.sv
