# =============================================================================
# chip_paths.tcl : Setup slack of the named paths between units
# =============================================================================

# ---- Design -----------------------------------------------------------------
foreach lib $::env(GY_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GY_NETLIST)
link_design gy_toe
read_sdc $::env(GY_SDC)

set sta_recovery_removal_checks_enabled 0

# ---- Paths ------------------------------------------------------------------
# Each path is named by the unit boundary pins it crosses, one list of pin
# patterns per -through. Synthesis keeps every unit and its larger submodules
# as their own modules, so their port pins survive in the netlist.
set checks {
  record_into_ordtab {
    {u_ordtab/frame_ordtab_rec*}
  }
  record_pop_ready {
    {u_ordtab/ordtab_frame_rec_ready*}
  }
  arm_response_checks {
    {u_txsched/ordtab_txsched_arm_rsp*}
  }
  arm_into_txspec {
    {u_txsched/ordtab_txsched_arm_rsp*}
    {g_port[0].u_txspec/txsched_txspec_*}
  }
  schedule_into_txspec {
    {g_port[0].u_txspec/txsched_txspec_*}
  }
  drain_end_out {
    {u_tcprx/u_ooo/g_drain[0].u_drain/drain_end*}
  }
  drain_pick_in {
    {u_tcprx/u_ooo/g_drain[0].u_drain/ready* u_tcprx/u_ooo/g_drain[0].u_drain/runs*}
  }
  rtx_stage_into_grant {
    {u_txsched/g_port[0].u_port/rtx_txsched_stage*}
  }
  rtx_grant_out {
    {u_txsched/txsched_rtx_grant* u_txsched/txsched_rtx_discard*}
  }
}

# ---- Report -----------------------------------------------------------------
set summary [open $::env(GY_CHIP_PATHS) w]
puts $summary [format "%-24s %10s  %s" path slack_ps endpoint]
close $summary
set detail $::env(GY_CHIP_DETAIL)
close [open $detail w]

dict for {name throughs} $checks {
  set args {}
  foreach patterns $throughs {
    set pins [get_pins -quiet $patterns]
    if {[llength $pins] == 0} {
      error "chip path $name: no pin matches $patterns"
    }
    lappend args -through $pins
  }
  set paths [find_timing_paths -path_delay max {*}$args]
  if {[llength $paths] == 0} {
    error "chip path $name: no timed path"
  }
  set path [lindex $paths 0]
  set summary [open $::env(GY_CHIP_PATHS) a]
  puts $summary [format "%-24s %10.1f  %s -> %s" $name [get_property $path slack] \
                   [get_full_name [get_property $path startpoint]] \
                   [get_full_name [get_property $path endpoint]]]
  close $summary
  set out [open $detail a]
  puts $out "==== $name"
  close $out
  report_checks -path_delay max {*}$args -fields {fanout} -digits 1 >> $detail
}
