# macros and the clock-gate cell stay black boxes
foreach lib $::env(ADL_BLACKBOX_LIBS) {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS {*}$::env(ADL_DEFINES) --ignore-assertions \
  --top $::env(ADL_TOP) {*}$::env(ADL_FILES)
yosys hierarchy -check -top $::env(ADL_TOP)
yosys proc
yosys flatten

# every latch fails, because the clock gate is the cell-based wrapper here
set latches [yosys tee -q -s result.string select -list \
  t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*]
if { [string trim $latches] ne "" } {
  yosys log "ADL elab: latches found:\n$latches"
  error "unintended latches"
}

# read_slang ties undriven variable bits to x, which check does not see
set netlist $::env(ADL_ELAB_DIR)/elab.il
yosys write_rtlil $netlist
set undriven {}
set cell_type ""
set fh [open $netlist r]
while { [gets $fh line] >= 0 } {
  set line [string trim $line]
  if { [regexp {^cell (\S+) } $line -> cell_type] } {
    set driver ""
  } elseif { $cell_type eq "\$buf" && [regexp {^connect \\A (\d+'x+)$} $line -> driver] } {
  } elseif { $cell_type eq "\$buf" && $driver ne "" && [regexp {^connect \\Y (.+)$} $line -> net] } {
    lappend undriven $net
  } elseif { $line eq "end" } {
    set cell_type ""
  }
}
close $fh
if { [llength $undriven] > 0 } {
  yosys log "ADL elab: driven by x only:\n[join $undriven \n]"
}

# loops, undriven and multiply driven nets
set check_failed [catch { yosys check -assert }]
if { $check_failed || [llength $undriven] > 0 } {
  error "elaboration check failed"
}
yosys log "ADL elab: clean"
