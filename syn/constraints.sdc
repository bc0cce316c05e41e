# =============================================================================
# constraints.sdc : Timing at 390.625 MHz on ASAP7
# =============================================================================

# ---- Clock ------------------------------------------------------------------
# ASAP7 libraries are in picoseconds.
set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# ---- Port budgets -----------------------------------------------------------
# Every neighbour of the engine, and every neighbour of a unit laid out alone,
# runs on clk. Both minimum figures come from the RVT register library at the
# fast corner, where hold is hardest to meet, and are applied at both corners.
#
# Minimum input delay: the fastest clock-to-output of any register in the FF
# library is 32 ps (DFFHQNx1, 5 ps clock transition, smallest load). 15 ps is
# used, so that 17 ps is left for skew between the neighbour's clock and the
# reference flop below, which is not otherwise modelled.
#
# Minimum output delay: minus the hold time of the capturing register. Hold in
# the FF library is at most 18.3 ps with transitions up to 40 ps on both pins
# (DFFASRHQNx1), so -20 ps is used, with no credit for the wire to it. At WC
# hold rises to 32 ps, but the slowest corner's clock-to-output is at least
# 69 ps, so the same figures hold there.
set fast_clk_to_q 15
set fast_hold     20

# Maximum delays are shares of the period, in the order input max, output max.
# The input share is spent outside on the neighbour's clock-to-output, logic
# and route, and the output share on the route, the neighbour's logic and its
# setup.
#
# XGMII (640 ps each way): the PCS on the same clock drives and captures its
# lanes in registers beside the engine, so only clock-to-output or setup and a
# short route are spent outside.
set budget(xgmii)    {0.25 0.25}
# Strategy (768 ps each way): the strategy and risk logic registers its order
# requests and stream accepts, and registers the engine's responses and
# decoded stream, but can decode either before its registers. It gets the
# share of a neighbouring unit.
set budget(strategy) {0.30 0.30}
# Host (896 ps each way): the AXI4-Lite and AXI4-Stream ports reach the host
# interconnect across the die, so the route outside takes the largest share.
set budget(host)     {0.35 0.35}
# Time (512 ps in): the time unit drives time_in straight from its counter
# register, so only clock-to-output and the route are spent outside. time_in
# has no output, and the second figure is unused.
set budget(time)     {0.20 0.20}
# Unit (768 ps each way): a port between units is given the share of a
# neighbouring unit's register and the logic on its side. Every unit is laid
# out against the same share, so the unit layouts alone do not show that a
# path through two units fits one period. Those paths are timed on the whole
# netlist (make synth-paths-small and make synth-paths-large).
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
# In the whole engine, rst_n is the asynchronous reset and enters through
# gy_rst_sync only, so its arrival is not timed against clk. Release from the
# synchronizer is an ordinary path to the reset pins, timed by their recovery
# and removal checks wherever those are on (not before placement). A unit laid out alone has no
# synchronizer, and its rst_n is the synchronizer's registered output, so
# there it keeps the unit budget and its recovery and removal are timed.
if {[llength [get_cells -quiet u_rst_sync*]]} {
  set_false_path -from [get_ports rst_n]
}
