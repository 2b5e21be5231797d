# Time range, instant count against the index and the tag, k-induction with depth 4
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . sw_pkg.sv sw_interp_nco.sv nco_prop.sv --top nco_prop
prep -top nco_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/pkg/sw_pkg.sv
../../../rtl/include/sw_assert.svh
../../../rtl/interp/sw_interp_nco.sv
nco_prop.sv
