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

// The synchronized reset drives the units' asynchronous resets and the
// checkers' disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/gy_rst_sync.sv" -match "*sync_q*"

// abort is the order port's own name for the strategy's decision. Verilator
// renames C++ keywords in its output, so the match is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/gy_pkg.sv" -match "*'abort'*"
