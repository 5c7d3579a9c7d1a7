source $::env(SCRIPTS_DIR)/load.tcl

# ADL_STAGE is synth (ideal clock, no parasitics) or final (routed)
set stage $::env(ADL_STAGE)
if { $stage eq "synth" } {
  load_design 1_synth.odb 1_synth.sdc

  # the reset tree is one unbuffered net before placement, so only data
  # pins are timed here
  sta::set_recovery_removal_checks_enabled 0
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    error "6_final.spef is missing"
  }
  sta::set_recovery_removal_checks_enabled 1
}

set report_file $::env(ADL_TIMING_REPORT)
close [open $report_file w]
proc emit { line } {
  set channel [open $::report_file a]
  puts $channel $line
  close $channel
}

# cell counts
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] eq "CORE" } {
    incr cells
  }
}
emit "stage $stage"
emit "cells $cells"
emit "macros $macros"
emit "flops [llength [all_registers -edge_triggered -cells]]"
emit "latches [llength [all_registers -level_sensitive -cells]]"
if { $stage ne "synth" } {
  emit "routed [design_is_routed -verbose]"

  # area without fillers, as the flow's utilization counts it
  set block [ord::get_db_block]
  set micron [[ord::get_db_tech] getDbUnitsPerMicron]
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { ![$master isFiller] } {
      set area [expr { $area + double([$master getWidth]) * [$master getHeight] }]
    }
  }
  set core [$block getCoreArea]
  emit "area [format %.1f [expr { $area / $micron / $micron }]]"
  emit "utilization [format %.1f [expr { 100.0 * $area / ([$core dx] * double([$core dy])) }]]"
  emit "skew_setup [format %.1f [sta::worst_clock_skew -setup -include_internal_latency]]"
  emit "skew_hold [format %.1f [sta::worst_clock_skew -hold -include_internal_latency]]"
}

# slack per corner
foreach corner $::env(CORNERS) {
  emit "setup_ws $corner [format %.1f [sta::worst_slack -max -scene $corner]]"
  emit "setup_tns $corner [format %.1f [sta::total_negative_slack -max -scene $corner]]"
  emit "hold_ws $corner [format %.1f [sta::worst_slack -min -scene $corner]]"
  emit "hold_tns $corner [format %.1f [sta::total_negative_slack -min -scene $corner]]"
}

# worst endpoints and the worst path in full
foreach corner $::env(CORNERS) {
  emit "begin setup_paths $corner"
  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -endpoint_path_count 1 -format end -digits 1 >> $report_file
  report_checks -path_delay max -scenes $corner -format full \
    -fields {fanout cap slew} -digits 1 >> $report_file
  emit "end setup_paths $corner"
}
if { $stage ne "synth" } {
  foreach corner $::env(CORNERS) {
    emit "begin hold_paths $corner"
    report_checks -path_delay min -scenes $corner -format full \
      -fields {fanout cap slew} -digits 1 >> $report_file
    emit "end hold_paths $corner"
  }
}
# paths from an input port to an output port through logic alone; every port
# is registered on at least one side, so the list must be empty (the clock is
# left out, and the flops' asynchronous clear arcs are off in OpenSTA)
set io_inputs [all_inputs -no_clocks]
set io_ends [find_timing_paths -from $io_inputs -to [all_outputs] -path_delay max \
  -unconstrained -group_path_count 100000 -endpoint_path_count 1]
emit "io_inputs [llength $io_inputs]"
emit "io_paths [llength $io_ends]"
emit "begin io_paths all"
foreach end $io_ends {
  emit "endpoint [get_full_name [[$end path] pin]]"
}
if { [llength $io_ends] > 0 } {
  report_checks -from $io_inputs -to [all_outputs] -path_delay max -unconstrained \
    -format full -digits 1 >> $report_file
}
emit "end io_paths all"

emit "done"
