# Run-length histogram bins at 3 bits, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_qmon_pkg.sv sw_qmon_runs.sv qmon_hist_prop.sv --top qmon_hist_prop
prep -top qmon_hist_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/include/sw_assert.svh
../../../rtl/pkg/sw_pkg.sv
../../../rtl/qmon/sw_qmon_pkg.sv
../../../rtl/qmon/sw_qmon_runs.sv
qmon_hist_prop.sv
