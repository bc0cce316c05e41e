# =============================================================================
# signoff.tcl : Routing state and worst slack at each corner
# =============================================================================

# The flow's final report gives the worst slack over both corners together, so
# each corner is reported on its own here, after routing and extraction.
set signoff_file $::env(REPORTS_DIR)/6_gy_signoff.rpt

set out [open $signoff_file w]
puts $out "routed [design_is_routed]"
close $out

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set out [open $signoff_file a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $check -scenes $corner -format slack_only -digits 1 >> $signoff_file
  }
}
