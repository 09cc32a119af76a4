# Time the reset from clock tree synthesis on

puts "pnr: timing the reset paths from here on"
unset_path_exceptions -from [get_ports i_rst_n] -to [all_registers -data_pins]

# Stop when the placement exception is still in force
set reset_paths [find_timing_paths -from [get_ports i_rst_n] -to [all_registers -data_pins] -path_delay max]
if { [llength $reset_paths] == 0 } {
  error "pnr: the reset paths are still untimed after the placement exception was removed"
}
puts "pnr: reset paths timed, worst slack [get_property [lindex $reset_paths 0] slack] ns"
