// =============================================================================
// tb_ram.vlt : Verilator waivers for the RAM wrapper testbench build
// =============================================================================

`verilator_config

// The shared package holds sizes for every unit, and the wrappers use few.
lint_off -rule UNUSEDPARAM -file "*rtl/gy_pkg.sv"
// A package field named abort is part of the order port.
lint_off -rule SYMRSVDWORD -file "*rtl/gy_pkg.sv"
