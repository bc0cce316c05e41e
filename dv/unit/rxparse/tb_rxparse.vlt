// =============================================================================
// tb_rxparse.vlt : Verilator waivers for the gy_rxparse testbench build
// =============================================================================

`verilator_config

// The shared package holds sizes for every unit, and a unit test uses few.
lint_off -rule UNUSEDPARAM -file "*rtl/gy_pkg.sv"
// A package field named abort is part of the order port.
lint_off -rule SYMRSVDWORD -file "*rtl/gy_pkg.sv"
// The testbench keeps its transaction classes beside the module.
lint_off -rule DECLFILENAME -file "*dv/unit/rxparse/tb_rxparse.sv"
// Stimulus is applied with blocking assignments at the falling edge.
lint_off -rule BLKSEQ -file "*dv/unit/rxparse/tb_rxparse.sv"
// Members of testbench classes are reported as unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rxparse/tb_rxparse.sv" -match "*not driven, nor used*"
