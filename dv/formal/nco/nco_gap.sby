# Gap behind the next instant with every range check, bounded to 12 clocks from reset
[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DNCO_GAP -I . sw_pkg.sv sw_interp_nco.sv nco_prop.sv --top nco_prop
prep -top nco_prop

# Paths are relative to this directory, where the proof runs
[files]
../../../rtl/pkg/sw_pkg.sv
../../../rtl/include/sw_assert.svh
../../../rtl/interp/sw_interp_nco.sv
nco_prop.sv
