# =============================================================================
# constraints.sdc : Timing at 390.625 MHz on ASAP7
# =============================================================================

# ---- Clock ------------------------------------------------------------------
# ASAP7 libraries are in picoseconds.
set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# ---- Port budgets -----------------------------------------------------------
# Every neighbour of the engine, and every neighbour of a unit laid out alone,
# runs on clk. A minimum input delay is the fastest clock-to-output of a
# small register at the fast corner (13 ps, rounded up to 15 ps). A minimum
# output delay is minus the hold time of the capturing register at the fast
# corner (up to 20 ps), with no credit taken for the wire to it.
set fast_clk_to_q 15
set fast_hold     20

# Budgets as fractions of the period, in the order input max, output max.
# XGMII: the PCS on the same clock drives and captures its lanes in
# registers beside the engine, so only clock-to-output, setup and a short
# route are spent outside.
set budget(xgmii)    {0.25 0.25}
# Strategy: the strategy and risk logic registers its order requests and
# stream accepts but may decode them before the engine, so its share is the
# same as that of a neighbouring unit.
set budget(strategy) {0.30 0.30}
# Host: the AXI4-Lite and AXI4-Stream ports reach the host interconnect
# across the die, so the route outside takes the largest share.
set budget(host)     {0.35 0.35}
# Time: the time unit drives time_in straight from its counter register.
set budget(time)     {0.20 0.20}
# Units: a port between units gets the share of a neighbour's register and
# its output logic, so a path through two units fits one period.
set budget(unit)     {0.30 0.30}

# ---- Reference register ------------------------------------------------------
# A neighbour's registers sit on the same balanced clock tree as the unit's
# own, so port delays are given against the clock at one flop of the unit
# (the first in name order, macros left out) rather than against the ideal
# edge. Before clock tree synthesis the clock is ideal and the reference adds
# nothing. After it, the insertion delay (near 490 ps at WC in gy_ordtab)
# would otherwise be charged to every input hold path and credited to every
# input setup path.
set reference_flops {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend reference_flops [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $reference_flops] 0]]

proc gy_port_budget {kind inputs outputs} {
  global budget clk_period fast_clk_to_q fast_hold reference_pin
  lassign $budget($kind) input_share output_share
  set reference [list -clock clk -reference_pin $reference_pin]
  if {[llength $inputs]} {
    set_input_delay -max [expr {$input_share * $clk_period}] {*}$reference $inputs
    set_input_delay -min $fast_clk_to_q {*}$reference $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -max [expr {$output_share * $clk_period}] {*}$reference $outputs
    set_output_delay -min [expr {-$fast_hold}] {*}$reference $outputs
  }
}

proc gy_group {kind patterns} {
  set inputs  [get_ports -quiet -filter "direction == input" $patterns]
  set outputs [get_ports -quiet -filter "direction == output" $patterns]
  gy_port_budget $kind $inputs $outputs
}

# ---- Port delays ------------------------------------------------------------
# The unit budget goes on every port first, and each named group then
# replaces it on its own ports.
gy_port_budget unit [all_inputs -no_clocks] [all_outputs]
gy_group xgmii    {xgmii_*}
gy_group strategy {ord_* dec_*}
gy_group host     {s_axil_* host_* irq}
gy_group time     {time_in*}

# ---- Exceptions -------------------------------------------------------------
# rst_n is asynchronous and enters through gy_rst_sync only, so its arrival is
# not timed against clk. Release from the synchronizer is timed as usual.
set_false_path -from [get_ports rst_n]
