# Slice table pin groups

# Keep the watermark's forecast pins and the matcher's event handshake in one
# group, because the forecast and the event valid both decide the record
# register's load in the same cycle
set block [ord::get_db_block]
set forecast_pins {}
foreach term [$block getBTerms] {
  set name [$term getName]
  if {[regexp {^(wm_st_forecast\w*|trig_st_ev_valid|st_trig_ev_ready)(\[\d+\])?$} $name]} {
    lappend forecast_pins $name
  }
}
if {[lsearch -exact $forecast_pins st_trig_ev_ready] < 0 || [llength $forecast_pins] < 4} {
  error "bw_slice_table_pins: found only the pins $forecast_pins of the forecast group"
}
set_io_pin_constraint -group -pin_names $forecast_pins
puts "bw_slice_table_pins: [llength $forecast_pins] forecast and event pins in one group"
