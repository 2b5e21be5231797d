# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
yosys read_slang -D SYNTHESIS --top sw_prml_top -f rtl/top/sw_prml_top.f
yosys hierarchy -check -top sw_prml_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
