# Slow-corner timing after the flow's floorplan step, or after placement when SW_RC is set

foreach lib $::env(SW_LIBS) {
  read_liberty $lib
}
read_db $::env(SW_ODB)
read_sdc $::env(SW_SDC)

# Wire parasitics from the placement
set placed [info exists ::env(SW_RC)]
if {$placed} {
  source $::env(SW_RC)
  estimate_parasitics -placement
  set reset_setup_slack [worst_slack -max]
}

# Resets are not buffered before placement, so only data pins are timed here. Placed runs keep
# the same exclusion for comparison and also give the slack with reset paths included.
set_false_path -from [get_ports rst_ni]
set reset_flops [get_cells -quiet {u_reset_sync.sync_q*}]
if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}
set sta_recovery_removal_checks_enabled 0

set report $::env(SW_REPORT)
set setup_slack [worst_slack -max]
set hold_slack [worst_slack -min]

set out [open $report w]
puts $out "cells [llength [get_cells *]]"
puts $out "setup_slack [format %.3f $setup_slack]"
puts $out "hold_slack [format %.3f $hold_slack]"
if {$placed} {
  puts $out "reset_setup_slack [format %.3f $reset_setup_slack]"
}
close $out

report_tns >> $report
report_wns >> $report
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 3 >> $report
report_checks -path_delay min -digits 3 >> $report
