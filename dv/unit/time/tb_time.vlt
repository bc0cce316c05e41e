// =============================================================================
// tb_time.vlt : Verilator waivers for the gy_time testbench build
// =============================================================================

`verilator_config

// The shared package holds sizes for every unit, and a unit test uses few.
lint_off -rule UNUSEDPARAM -file "*rtl/gy_pkg.sv"
// A package field named abort is part of the order port.
lint_off -rule SYMRSVDWORD -file "*rtl/gy_pkg.sv"
// Stimulus is applied with blocking assignments at the falling edge.
lint_off -rule BLKSEQ -file "*dv/unit/time/tb_time.sv"
