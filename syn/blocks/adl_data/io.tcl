# clock input at the middle of the band, where the macro clock pins are
place_pin -pin_name clk_i -layer M4 -location {0 119.1} -force_to_die_boundary

# Requests, ways, rows and grants sit together on the left edge of the band.
# The requests reach data_enables_o through logic alone, so the inputs, the
# grant logic and that output are kept in one place.
set control {}
foreach port [get_ports *] {
  set name [get_name $port]
  if { $name ne "clk_i" && ![regexp {_[rw]data_} $name] } {
    lappend control $name
  }
}
set_io_pin_constraint -pin_names $control -region left:104-134
