// =============================================================================
// gy_cover_scope.vlt : Files outside the shipped RTL coverage
// =============================================================================

`verilator_config

// ---- Testbench, checkers and macro models ----------------------------------
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/macro/*"
coverage_off -file "*rtl/gy_fifo_chk.sv"
coverage_off -file "*rtl/gy_ram_1p_chk.sv"
coverage_off -file "*rtl/gy_ram_1r1w_chk.sv"

// ---- Verilator standard package ---------------------------------------------
coverage_off -file "*verilated_std.sv"

// ---- Cover modules ------------------------------------------------------------
// A cover module takes whole structures from its unit and reads a few fields
lint_off -rule UNUSEDSIGNAL -file "*dv/cover/*"
