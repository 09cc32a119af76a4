# Timing of the finished layout by corner

set figures_file $::env(REPORTS_DIR)/6_figures.rpt
puts "pnr: writing $figures_file"
set handle [open $figures_file w]

# Write the worst slack and total negative slack of each corner
foreach corner $::env(CORNERS) {
  puts $handle [format "setup_wns %s %.4f" $corner [worst_slack -max -scene $corner]]
  puts $handle [format "setup_tns %s %.4f" $corner [total_negative_slack -max -scene $corner]]
  puts $handle [format "hold_wns %s %.4f" $corner [worst_slack -min -scene $corner]]
  puts $handle [format "hold_tns %s %.4f" $corner [total_negative_slack -min -scene $corner]]
}

# Write the worst setup slack between registers and macros, without the ports
set internal [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_delay max -scenes slow -sort_by_slack]
if { [llength $internal] == 0 } {
  error "pnr: no timed path between registers"
}
puts $handle [format "setup_wns_internal slow %.4f" [get_property [lindex $internal 0] slack]]

# Count the setup and hold endpoints that fail
puts $handle "setup_violations [sta::endpoint_violation_count max]"
puts $handle "hold_violations [sta::endpoint_violation_count min]"

# Count the macros, the standard cells without fillers and the registers
set macros 0
set standard_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![$master isFiller] } {
    incr standard_cells
  }
}
puts $handle "standard_cells $standard_cells"
puts $handle "registers [expr { [llength [all_registers -cells]] - $macros }]"
puts $handle "macros $macros"

# Count the signal nets of two or more pins that have no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $handle "unrouted_nets $unrouted"

# Write the earliest and latest clock arrival at a register over both corners,
# which the unit budgets count in the shares of the unit's ports
set latencies {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock == 1"] {
  set arrival [get_property $pin arrival_max_rise]
  # Skip the pins that no clock reaches, whose arrival is infinite
  if { [string is double -strict $arrival] && abs($arrival) < 1e6 } {
    lappend latencies $arrival
  }
}
if { [llength $latencies] == 0 } {
  error "pnr: no clock arrival at a register"
}
set latencies [lsort -real $latencies]
puts $handle [format "clock_latency_min %.4f" [lindex $latencies 0]]
puts $handle [format "clock_latency_max %.4f" [lindex $latencies end]]
close $handle

# List the worst paths of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}

# List every failing setup endpoint of the slow corner with its startpoint
report_checks -path_delay max -scenes slow -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format summary > $::env(REPORTS_DIR)/6_failing_setup_slow.rpt
