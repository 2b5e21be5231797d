# Word-gated delay line at 4 words and 3 clocks, unbounded by PDR
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_word_delay.sv detect_delay_prop.sv --top detect_delay_prop
prep -top detect_delay_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/common/sw_word_delay.sv
detect_delay_prop.sv
