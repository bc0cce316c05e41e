// =============================================================================
// tb_tcprx.vlt : Verilator waivers for the gy_tcprx and gy_frame smoke builds
// =============================================================================

`verilator_config

// The shared package holds sizes for every unit, and a unit test uses few.
lint_off -rule UNUSEDPARAM -file "*rtl/gy_pkg.sv"
// gy_tcprx takes the recent-commit store and its types from the transmit
// package, whose frame layout constants it does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/gy_txspec_pkg.sv"
// A package field named abort is part of the order port.
lint_off -rule SYMRSVDWORD -file "*rtl/gy_pkg.sv"
// Stimulus is applied with blocking assignments at the falling edge.
lint_off -rule BLKSEQ -file "*dv/unit/tcprx/tb_gy_*.sv"
// Task arguments are integers, and only their low bits name a session or port.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tcprx/tb_gy_*.sv" -match "*function variable*"
