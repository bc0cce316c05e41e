// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

// Bound checkers sample each reset in disable iff, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*_n*"

// The last macro column of a RAM wrapper is padded past WIDTH, and the read
// bits of the padding are left unconnected.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gy_ram_1*.sv" -match "*'rdata_sel'*"
