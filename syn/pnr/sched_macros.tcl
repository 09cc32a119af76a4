# Scheduler macro placement

# The queue's ten macros sit in two rows along the top edge and two along the
# bottom edge, so the round robin and the rest of the logic keep the band
# between them to themselves. An outer row holds three macros across the
# core, and its pins face a channel that leads past the inner row, whose two
# macros stand at the ends with their pins facing the band. The ports are
# kept off the top and bottom edges (PLACE_PINS_ARGS in config.mk).

set block [ord::get_db_block]
set core [$block getCoreArea]
set x0 [ord::dbu_to_microns [$core xMin]]
set y0 [ord::dbu_to_microns [$core yMin]]
set x1 [ord::dbu_to_microns [$core xMax]]
set y1 [ord::dbu_to_microns [$core yMax]]

# Collect the macros in slice and half order
set macros {}
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {u_queue\.g_slice\\?\[([0-9]+)\\?\].*g_full\\?\[([0-9]+)\\?\]} $name -> slice half] } {
    error "pnr: macro $name is not a queue slice"
  }
  lappend macros [list [expr { 2 * $slice + $half }] $name]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
}
if { [llength $macros] != 10 } {
  error "pnr: found [llength $macros] queue macros, expected 10"
}
set macros [lmap entry [lsort -integer -index 0 $macros] { lindex $entry 1 }]

# Margins: the halo at the core edge and the channel in front of an outer row
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set margin $halo_y
set channel 100.0

# Columns: three across an outer row, two at the ends of an inner row
set gap [expr { (($x1 - $x0) - 3 * $width) / 2.0 }]
set band [expr { ($y1 - $y0) - 2 * ($margin + 2 * $height + $channel + $halo_y) }]
puts [format "pnr: queue macro gap %.1f um, channel %.1f um, band %.1f um" $gap $channel $band]
if { $gap < 0 || $band < 800 } {
  error "pnr: the core is too small for the queue macros"
}
set outer_x [list $x0 [expr { $x0 + $width + $gap }] [expr { $x1 - $width }]]
set inner_x [list $x0 [expr { $x1 - $width }]]

# Rows: outer and inner at the top with pins facing down, then at the bottom mirrored
set top_outer [expr { $y1 - $margin - $height }]
set top_inner [expr { $top_outer - $channel - $height }]
set bottom_outer [expr { $y0 + $margin }]
set bottom_inner [expr { $bottom_outer + $height + $channel }]
set places {}
foreach x $outer_x {
  lappend places [list $x $top_outer R0]
}
foreach x $inner_x {
  lappend places [list $x $top_inner R0]
}
foreach x $outer_x {
  lappend places [list $x $bottom_outer MX]
}
foreach x $inner_x {
  lappend places [list $x $bottom_inner MX]
}

# Place each macro on a grid point
foreach name $macros place $places {
  lassign $place x y orient
  set x [expr { round($x * 100) / 100.0 }]
  set y [expr { round($y * 100) / 100.0 }]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
}
