# Worst slack at each corner

set report $::env(REPORTS_DIR)/6_corner_slack.rpt
file delete $report

# Report setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $report a]
    puts $handle "corner $corner path_delay $delay"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 3 >> $report
  }
}

# Report where the macros of each memory stand
source [file join [file dirname [info script]] macro_report.tcl]
report_macro_rows $::env(REPORTS_DIR)/6_macro_rows.rpt

# Report the clocks, port delays and end points that the timer holds
source [file join [file dirname [info script]] constraint_report.tcl]
report_constraints $::env(REPORTS_DIR)/6_constraints.rpt $::env(REPORTS_DIR)/6_constraints.sdc
