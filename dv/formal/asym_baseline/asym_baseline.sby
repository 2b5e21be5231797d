# Baseline accumulator takes both terms exactly at the shift of its phase, the crossing term only in TRACK and the digital-sum term never in FREQ_ACQ, saturates and never wraps, restarts from the mid-point and skips earlier words, and a frozen or disabled loop never moves, unbounded by k-induction
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_asym_pkg.sv sw_asym_baseline.sv asym_baseline_prop.sv --top asym_baseline_prop
prep -top asym_baseline_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/asym/sw_asym_pkg.sv
../../../rtl/asym/sw_asym_baseline.sv
asym_baseline_prop.sv
