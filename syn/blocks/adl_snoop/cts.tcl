# The flops of the outputs below are read by the receiving blocks early in
# the cycle, and their budgets assume an insertion delay of 80 ps, while the
# full tree of this block takes over 200 ps. Each such flop is clocked from
# the buffer two levels above its leaf buffer, on its own branch, which cuts
# its insertion delay by two buffer stages. Their inputs have setup slack
# to spare at the earlier edge, and hold is repaired by the later stages of
# the flow.
set early_ports {snp_resv_ways_o snp_s2_valid_o snp_s2_set_o snp_s2_way_o}

proc clock_driver { net } {
  foreach iterm [$net getITerms] {
    if { [$iterm isOutputSignal] } {
      return [$iterm getInst]
    }
  }
  return ""
}

proc buffer_input_net { inst } {
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] && [$iterm getNet] ne "NULL" } {
      return [$iterm getNet]
    }
  }
  return ""
}

set moved 0
foreach port $early_ports {
  foreach path [find_timing_paths -to [get_ports $port*] -path_delay max \
                  -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set start [get_cells -of_objects [get_property $path startpoint]]
    set inst [sta::sta_to_db_inst $start]
    if { ![[$inst getMaster] isSequential] } {
      continue
    }
    set clock_pin [$inst findITerm CLK]
    set net [$clock_pin getNet]
    set up 0
    while { $up < 2 } {
      set driver [clock_driver $net]
      if { $driver eq "" || [[$driver getMaster] isSequential] } {
        break
      }
      set input [buffer_input_net $driver]
      if { $input eq "" || [clock_driver $input] eq "" } {
        break
      }
      set net $input
      incr up
    }
    if { $up == 2 } {
      $clock_pin disconnect
      $clock_pin connect $net
      incr moved
    }
  }
}
puts "early clock: $moved flops moved up two levels of the clock tree"
if { $moved == 0 } {
  error "early clock: no flop of $early_ports found below two clock buffers"
}
