# Verdict queue at 3 words plus 2 clocks: a loss verdict is committed exactly when the word closing a failing window of unmarked TRACK words leaves the line, never otherwise, bounded at 12 clocks, because abc pdr does not converge on the window sums and deeper bmc does not finish in 20 minutes
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_tl_pkg.sv sw_word_delay.sv sw_tl_verdict_queue.sv verdict_queue_prop.sv --top verdict_queue_prop
prep -top verdict_queue_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/timing/sw_tl_pkg.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/timing/sw_tl_verdict_queue.sv
verdict_queue_prop.sv
