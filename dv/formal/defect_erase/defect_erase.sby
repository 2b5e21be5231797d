# Every bit from first minus the pre-guard to last plus the post-guard leaves erased, and no other, on a 4-word line with guards up to 16 and 63, and with guards free per word every bit in the guards of a picked defect is erased, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_defect_pkg.sv sw_word_delay.sv sw_defect_mark.sv defect_erase_prop.sv --top defect_erase_prop
prep -top defect_erase_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/defect/sw_defect_pkg.sv
../../../rtl/common/sw_word_delay.sv
../../../rtl/defect/sw_defect_mark.sv
defect_erase_prop.sv
