# Verdict queue at 3 words plus 2 clocks: a loss verdict is committed exactly at its word's exit when no defect mark touched its window, never otherwise, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_word_delay.sv sw_tl_verdict_queue.sv verdict_queue_prop.sv --top verdict_queue_prop
prep -top verdict_queue_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/timing/sw_tl_verdict_queue.sv
verdict_queue_prop.sv
