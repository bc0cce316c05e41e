# =============================================================================
# corner_slack.tcl : Worst setup and hold slack at each corner
# =============================================================================

# The flow's final report gives the worst slack over both corners together, so
# each corner is reported on its own here, after routing and extraction.
set corner_file $::env(REPORTS_DIR)/6_corner_slack.rpt
file delete -force $corner_file

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set out [open $corner_file a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $check -scenes $corner -format slack_only -digits 1 >> $corner_file
  }
}
