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
# Each path is named by the boundary pins it crosses, one list of pin
# patterns per -through. Synthesis keeps the larger modules as their own
# level of hierarchy and flattens the rest into their parent with dotted
# instance names. Which units it keeps differs between the builds (gy_ordtab
# is kept in the large build only), so each pattern is given in both forms.
# Two pins on one net count as a single crossing, so each -through names one
# side. A path through the record dispatcher exists in the large build only.
proc both {path} {
  regsub {\.} $path / kept
  return [list $path $kept]
}

set checks [list \
  record_into_ordtab [list all [list \
    [both {u_ordtab.g_bank[0].u_pipe/frame_ordtab_rec*}]]] \
  record_pop_into_frame [list all [list \
    {{g_port[0].u_frame/ordtab_frame_rec_ready*}}]] \
  record_through_hash [list large [list \
    {{u_ordtab/g_disp.u_disp/frame_ordtab_rec*}} \
    {{u_ordtab/g_disp.u_disp/ordtab_frame_rec_ready*}}]] \
  key_ram_into_arm [list all [list \
    [concat [both {u_ordtab.u_arm/key_new_rdata*}] [both {u_ordtab.u_arm/key_orig_rdata*}]]]] \
  arm_response_into_checks [list all [list \
    [both {u_txsched.u_arm/ordtab_txsched_arm_rsp*}]]] \
  arm_response_into_txspec [list all [list \
    [both {u_txsched.u_arm/ordtab_txsched_arm_rsp*}] \
    {{g_port[0].u_txspec/txsched_txspec_*}}]] \
  schedule_into_txspec [list all [list \
    {{g_port[0].u_txspec/txsched_txspec_*}}]] \
  drain_end_selection [list all [list \
    {{u_tcprx/u_ooo/g_drain[0].u_drain/drain_end*}}]] \
  rtx_stage_into_grant [list all [list \
    [both {u_txsched.g_port[0].u_port/rtx_txsched_stage*}]]] \
  rtx_tag_check [list all [list \
    [both {u_txsched.g_port[0].u_port/arm_port_vlan*}]]] \
  rtx_grant_out [list all [list \
    [concat [both {u_txsched.g_port[0].u_port/txsched_rtx_grant*}] \
       [both {u_txsched.g_port[0].u_port/txsched_rtx_discard*}]]]] \
]

# The large build has two ports, so eight receive control bits per port.
set build [expr {[llength [get_ports xgmii_rx_ctrl*]] > 8 ? "large" : "small"}]

# ---- Report -----------------------------------------------------------------
set summary [open $::env(GY_CHIP_PATHS) w]
puts $summary [format "%-24s %10s  %s" path slack_ps "startpoint -> endpoint"]
close $summary
set detail $::env(GY_CHIP_DETAIL)
close [open $detail w]

dict for {name check} $checks {
  lassign $check builds throughs
  if {$builds ne "all" && $builds ne $build} {
    set summary [open $::env(GY_CHIP_PATHS) a]
    puts $summary [format "%-24s %10s  %s" $name none "not in the $build build"]
    close $summary
    continue
  }
  set args {}
  foreach patterns $throughs {
    set pins [get_pins -quiet $patterns]
    if {[llength $pins] == 0} {
      error "chip path $name: no pin matches $patterns"
    }
    lappend args -through $pins
  }
  # No path through every pin list in turn means that a register lies
  # between them, and the line says so.
  set paths [find_timing_paths -path_delay max {*}$args]
  set summary [open $::env(GY_CHIP_PATHS) a]
  if {[llength $paths] == 0} {
    puts $summary [format "%-24s %10s  %s" $name none "registered between the pins"]
    close $summary
    continue
  }
  set path [lindex $paths 0]
  puts $summary [format "%-24s %10.1f  %s -> %s" $name [get_property $path slack] \
                   [get_full_name [get_property $path startpoint]] \
                   [get_full_name [get_property $path endpoint]]]
  close $summary
  set out [open $detail a]
  puts $out "==== $name"
  close $out
  report_checks -path_delay max {*}$args -fields {fanout} -digits 1 >> $detail
}
