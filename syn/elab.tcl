# =============================================================================
# elab.tcl : yosys elaboration check for latches, loops and drivers
# =============================================================================

# ---- Inputs -----------------------------------------------------------------
set top    $::env(GY_TOP)
set small  $::env(GY_SMALL)
set macros [glob -directory rtl/macro -tails {fake*.sv}]

set slang_args [list -D SYNTHESIS --ignore-assertions --top $top -G SMALL=$small]
foreach macro $macros {
  lappend slang_args --blackboxed-module [file rootname $macro]
}
foreach flist $::env(GY_FLISTS) {
  lappend slang_args -f $flist
}

# ---- Read and elaborate -----------------------------------------------------
yosys read_slang {*}$slang_args
yosys hierarchy -check -top $top
yosys proc

# ---- Latches ----------------------------------------------------------------
# Latches are counted before any pass can rewrite them into flops.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# ---- Initial values ---------------------------------------------------------
yosys select -assert-none a:init

# ---- Drivers and loops ------------------------------------------------------
yosys flatten
yosys tee -o $::env(GY_CHECK_LOG) check -assert

# ---- Netlist ----------------------------------------------------------------
# The slang frontend drives an unassigned variable with x instead of leaving
# it floating. Once opt_clean folds those buffers, the named bits tied to x
# are found in the netlist.
yosys opt_clean
yosys write_json $::env(GY_NETLIST)
