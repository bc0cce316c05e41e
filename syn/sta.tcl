# =============================================================================
# sta.tcl : Setup slack per unit of the synthesized netlist
# =============================================================================

# ---- Design -----------------------------------------------------------------
foreach lib $::env(GY_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GY_NETLIST)
link_design $::env(GY_TOP)
read_sdc $::env(GY_SDC)

# Resets are not buffered before placement, so recovery and removal checks on
# the asynchronous reset pins stay off and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# ---- Unit of a pin or cell --------------------------------------------------
# A unit is the instance below gy_toe, with its port copy named. Synthesis
# flattens some units into gy_toe with dotted names, so the unit is read from
# the start of the name. Ports and anything else in gy_toe count as gy_toe.
proc unit_of {name} {
  set path [string map {\\ {}} $name]
  if {[regexp {^(g_port\[[0-9]+\]\.u_[a-z0-9_]+|u_[a-z0-9_]+)[./]} $path match unit]} {
    return $unit
  }
  return gy_toe
}

# ---- Size per unit ----------------------------------------------------------
set sizes {}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  dict incr sizes "[unit_of [get_full_name $cell]] cells"
}
foreach cell [all_registers -cells] {
  set unit [unit_of [get_full_name $cell]]
  if {[string match fake* [get_property $cell ref_name]]} {
    dict incr sizes "$unit macros"
  } else {
    dict incr sizes "$unit flops"
  }
}

set out [open $::env(GY_SIZES) w]
puts $out [format "%-24s %8s %8s %8s" unit cells flops macros]
foreach unit [lsort -unique [lmap key [dict keys $sizes] {lindex $key 0}]] {
  set row {}
  foreach kind {cells flops macros} {
    lappend row [expr {[dict exists $sizes "$unit $kind"] ? [dict get $sizes "$unit $kind"] : 0}]
  }
  puts $out [format "%-24s %8d %8d %8d" $unit {*}$row]
}
close $out

# ---- Worst path per unit ----------------------------------------------------
set ends [find_timing_paths -path_delay max -group_path_count 1000000 \
            -endpoint_path_count 1 -sort_by_slack]

set units {}
foreach end $ends {
  set pin  [get_property $end endpoint]
  set to   [get_full_name $pin]
  set unit [unit_of $to]
  if {![dict exists $units $unit]} {
    set from [get_full_name [get_property $end startpoint]]
    dict set units $unit [list [get_property $end slack] $from $to [unit_of $from] $pin]
  }
}

set out [open $::env(GY_UNITS) w]
puts $out [format "%-24s %10s %10s  %s" unit slack_ps from_unit endpoint]
dict for {unit worst} $units {
  lassign $worst slack from to from_unit
  puts $out [format "%-24s %10.1f %10s  %s" $unit $slack $from_unit $to]
}
puts $out [format "%-24s %10d" endpoints [llength $ends]]
close $out

# ---- Path details -----------------------------------------------------------
set detail [open $::env(GY_PATHS) w]
close $detail
dict for {unit worst} $units {
  report_checks -path_delay max -to [lindex $worst 4] -fields {fanout} \
    -digits 1 >> $::env(GY_PATHS)
}
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end >> $::env(GY_PATHS)
