# Worst slack of the routed unit at each corner, per path group
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/6_corner_slack.rpt
set channel [open $report w]
close $channel

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}
