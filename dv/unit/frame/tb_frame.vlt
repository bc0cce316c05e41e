// =============================================================================
// tb_frame.vlt : Verilator waivers for the gy_frame testbench
// =============================================================================

`verilator_config

// The shared package holds sizes for every unit, and a unit test uses few.
lint_off -rule UNUSEDPARAM -file "*rtl/gy_pkg.sv"
// A package field named abort is part of the order port.
lint_off -rule SYMRSVDWORD -file "*rtl/gy_pkg.sv"
// The testbench updates its own model state with blocking assignments in the
// clock process, and drives the DUT with nonblocking ones.
lint_off -rule BLKSEQ -file "*dv/unit/frame/tb_frame*.sv"
// Model arithmetic mixes int and longint cycle counts and byte widths.
lint_off -rule WIDTHEXPAND -file "*dv/unit/frame/tb_frame*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/frame/tb_frame*.sv"
// Lint counts class members as design signals and reports them unused or
// undriven, and session numbers are passed as int.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/frame/tb_frame*.sv"
lint_off -rule UNDRIVEN -file "*dv/unit/frame/tb_frame*.sv"
// The reference package holds several classes.
lint_off -rule DECLFILENAME -file "*dv/unit/frame/tb_frame*.sv"
