# =============================================================================
# constraints.sdc : Timing at 390.625 MHz on ASAP7
# =============================================================================

# ---- Clock ------------------------------------------------------------------
# ASAP7 libraries are in picoseconds.
set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# ---- Port delays ------------------------------------------------------------
set input_max  [expr {0.30 * $clk_period}]
set input_min  [expr {0.02 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.00 * $clk_period}]

set_input_delay  -max $input_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ---- Reset ------------------------------------------------------------------
# rst_n is asynchronous and enters through gy_rst_sync only, so its arrival is
# not timed against clk.
set_false_path -from [get_ports rst_n]
