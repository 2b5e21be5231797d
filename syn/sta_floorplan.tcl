# Slow-corner timing of a floorplan after the flow's design and timing repair, or of a placement
# when SW_PLACED is set

foreach lib $::env(SW_LIBS) {
  read_liberty $lib
}
read_db $::env(SW_ODB)
read_sdc $::env(SW_SDC)
source $::env(SW_RC)

# Synthesis leaves high-fanout nets such as the resets unbuffered, and the floorplan step
# repairs no design rule, so we run the repairs that the flow runs after placement here, on
# the unplaced netlist with no wire load. Without -pre_placement, repair_design leaves the
# synchronized reset (about 19,000 loads) and the soft reset unbuffered, and repair_timing
# cannot make up for it.
set placed [info exists ::env(SW_PLACED)]
if {$placed} {
  estimate_parasitics -placement
} else {
  repair_design -pre_placement
  repair_timing -setup -skip_last_gasp
}

set report $::env(SW_REPORT)
set setup_slack [worst_slack -max]
set hold_slack [worst_slack -min]

set out [open $report w]
puts $out "cells [llength [get_cells *]]"
puts $out "setup_slack [format %.3f $setup_slack]"
puts $out "hold_slack [format %.3f $hold_slack]"
close $out

report_tns >> $report
report_wns >> $report
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 3 >> $report
report_checks -path_delay min -digits 3 >> $report
