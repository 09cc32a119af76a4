# Synthesis of the full design at the slow corner
# Arguments: top, file list, constraints, output folder

lassign $argv top file_list sdc out
set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# Expand a file list with nested -f entries
proc expand_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      set files [concat $files [expand_list [string trim [string range $line 3 end]]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

puts "synth: reading libraries"
set_thread_count $::env(SYNTH_THREADS)
read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_lef $ref/sg13g2_stdcell/lef/sg13g2_tech.lef

puts "synth: reading $top"
read_rtl -top $top -define HTH_SRAM_MACROS {*}[expand_list $file_list]
set_design_rules -same_polarity
# The block is laid out unit by unit: keep the units' borders, so that each is
# built as it is laid out and the top level's port-to-port paths do not set
# the period the units are built for
if {$top eq "hth_rtsa"} {
  set_keep_hierarchy hth_zoom hth_intake hth_fstore hth_window hth_sched hth_engine \
    hth_detect hth_trigger hth_dma hth_regs hth_persist
}
link_design $top
read_sdc $sdc

# Let the period float so that every path is built fast, then time against the constraints
puts "synth: synthesizing"
synthesize -tradeoff 1

puts "synth: reports"
report_estimate -path_count 4
puts "=== worst slack against the constraints"
report_worst_slack -as_given
report_checks -as_given -path_count 50 -format end
report_cell_usage > $out/cells.txt
write_netlist $out/$top.v
puts "synth: done"
