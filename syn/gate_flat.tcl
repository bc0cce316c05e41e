# =============================================================================
# gate_flat.tcl : flatten a netlist to simple gates for simulation
# =============================================================================

# ---- Inputs -----------------------------------------------------------------
set top     $::env(GY_TOP)
set netlist $::env(GY_NETLIST)
set flat    $::env(GY_FLAT)
set libs    $::env(GY_LIBS)
set macros  $::env(GY_MACRO_LIBS)
set counts  $::env(GY_COUNTS)

yosys -import

# ---- Cell counts ------------------------------------------------------------
proc cell_count {selection} {
  tee -q -o $::counts.tmp select -count {*}$selection
  set file [open $::counts.tmp]
  set found [scan [read $file] "%d objects" count]
  close $file
  file delete $::counts.tmp
  if {$found != 1} {
    error "no cell count for $selection"
  }
  return $count
}

proc record {name value} {
  set file [open $::counts a]
  puts $file [format "%-28s %9d" $name $value]
  close $file
}

file delete -force $counts

# ---- Netlist with the cells as black boxes ----------------------------------
# Every cell type of the netlist must be defined by one of the libraries. The
# flow keeps every unit as a module of its own, so that mark is dropped before
# flattening.
foreach lib $libs {
  read_liberty -lib $lib
}
read_verilog $netlist
hierarchy -check -top $top
setattr -mod -unset keep_hierarchy
flatten -noscopeinfo
yosys cd $top

set cells   [cell_count {t:*}]
set library [cell_count {t:*_ASAP7_75t_*}]
set flops   [cell_count {t:DFF*_ASAP7_75t_* t:SDF*_ASAP7_75t_*}]
set latches [cell_count {t:DHL*_ASAP7_75t_* t:DLL*_ASAP7_75t_*}]
set rams    [cell_count {t:fakeram* t:fakeregfile*}]
tee -q -o $counts.cells stat

record "netlist cells" $cells
record "netlist flops" $flops
record "netlist latches" $latches
record "netlist macros" $rams
if {$cells != $library + $rams} {
  error "[expr {$cells - $library - $rams}] cells of $top are neither library cells nor macros"
}
if {$flops == 0} {
  error "the netlist of $top holds no flop"
}

# Cells that load nothing, flops among them, are removed here as they will be
# from the flat netlist, so the counts of both compare.
opt_clean
set flops   [cell_count {t:DFF*_ASAP7_75t_* t:SDF*_ASAP7_75t_*}]
set latches [cell_count {t:DHL*_ASAP7_75t_* t:DLL*_ASAP7_75t_*}]
set rams    [cell_count {t:fakeram* t:fakeregfile*}]
record "loaded cells" [cell_count {t:*}]
record "loaded flops" $flops
record "loaded latches" $latches
record "loaded macros" $rams

# ---- Cell functions ---------------------------------------------------------
# Cells read again with their functions replace the black boxes. A cell
# without a function (a clock gate) stays a black box and fails below. The
# macros stay black boxes, for their simulation models.
yosys cd
foreach lib $libs {
  if {$lib ni $macros} {
    read_liberty -overwrite -ignore_miss_func $lib
  }
}
hierarchy -top $top
flatten -noscopeinfo
opt_clean
yosys cd $top

# ---- Checks -----------------------------------------------------------------
# Only the macros may be left as instances. The liberty model of the set and
# reset flop also holds the inverted state, which loads nothing and is
# removed, so every flop of the netlist leaves exactly one flop.
select -assert-none t:* {t:$_*} %d t:fakeram* %d t:fakeregfile* %d

set flat_flops   [cell_count {t:$_DFF*}]
set flat_latches [cell_count {t:$_DLATCH*}]
set flat_rams    [cell_count {t:fakeram* t:fakeregfile*}]
record "flat gates" [cell_count {t:$_*}]
record "flat flops" $flat_flops
record "flat latches" $flat_latches
record "flat macros" $flat_rams
if {$flat_flops != $flops} {
  error "$flops loaded flops in the netlist, $flat_flops after flattening"
}
if {$flat_latches != $latches} {
  error "$latches loaded latches in the netlist, $flat_latches after flattening"
}
if {$flat_rams != $rams} {
  error "$rams loaded macros in the netlist, $flat_rams after flattening"
}

yosys cd
select -assert-mod-count 1 A:blackbox %n
tee -q -o $counts.check check -assert

# ---- Simple netlist ---------------------------------------------------------
# Equal gates are merged and constants folded, so the clear input tied off in
# every set and reset flop is removed and all flops share a few reset nets.
# Flops are not merged, because each starts from its own value. Only ports and
# flops keep their names, which keeps the file small enough for Verilator.
yosys cd $top
opt_expr
opt_merge {t:$_DFF*} %n
opt_dff -nodffe -nosdff -keepdc
opt_clean -purge
yosys rename -hide w:* x:* %d {t:$_DFF*} {%co1:+[Q]} w:* %i %d

set simple_flops [cell_count {t:$_DFF*}]
record "simple gates" [cell_count {t:$_*}]
record "simple flops" $simple_flops
if {$simple_flops != $flops} {
  error "$flops loaded flops in the netlist, $simple_flops after simplification"
}

# ---- Flat netlist -----------------------------------------------------------
yosys cd
write_verilog -noattr $flat
