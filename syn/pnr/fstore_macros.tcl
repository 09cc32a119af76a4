# Frame store macro placement

# Bank b belongs to read group b / 4 and sits at place b mod 4 in it. Each
# bank is two macros, g_full[0] with word bits 0 to 63 and g_full[1] with bits
# 64 to 127. Each group has a row of tiles, one each side of a central band.
# A tile is two rows of macros with their pins facing a channel between them,
# so the four macros that one read select takes (one half of the four banks
# of a group) lie within one macro width of each other, facing that channel.
# The band joins the four channels and leaves room for the write buffer and
# the readers, which every group reaches along its own row.

set block [ord::get_db_block]
set core [$block getCoreArea]
set x0 [ord::dbu_to_microns [$core xMin]]
set y0 [ord::dbu_to_microns [$core yMin]]
set x1 [ord::dbu_to_microns [$core xMax]]
set y1 [ord::dbu_to_microns [$core yMax]]

# Collect the macros by bank and half
set macros {}
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_bank\\?\[([0-9]+)\\?\].*g_full\\?\[([0-9]+)\\?\]} $name -> bank half] } {
    error "pnr: macro $name is not a frame-store bank"
  }
  dict set macros $bank $half $name
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
}
if { [dict size $macros] != 16 } {
  error "pnr: found [dict size $macros] frame-store banks, expected 16"
}

# Margins: the halo between two columns, two back-to-back tiles and the core edge
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set column_gap [expr { 2 * $halo_x }]
set tile_gap [expr { 2 * $halo_y }]
set margin [expr { 2 * $halo_x }]

# Columns: A and B left of the band take half 0, C and D right of it half 1
set band [expr { ($x1 - $x0) - 4 * $width - 2 * $column_gap - 2 * $margin }]
set x_a [expr { $x0 + $margin }]
set x_b [expr { $x_a + $width + $column_gap }]
set x_c [expr { $x_b + $width + $band }]
set x_d [expr { $x_c + $width + $column_gap }]

# Rows: four tiles from the bottom, group 0 lowest
set pitch [expr { (($y1 - $y0) - 2 * $margin + $tile_gap) / 4.0 }]
set channel [expr { $pitch - $tile_gap - 2 * $height }]
puts [format "pnr: frame-store band %.1f um, group channels %.1f um" $band $channel]
if { $band < 200 || $channel < 100 } {
  error "pnr: the core is too small for the frame-store tiles"
}

# Place each bank's halves: places 0 and 1 above the channel, 2 and 3 below it
dict for {bank halves} $macros {
  set group [expr { $bank / 4 }]
  set place [expr { $bank % 4 }]
  set tile_y [expr { $y0 + $margin + $group * $pitch }]
  if { $place < 2 } {
    # Pins on the lower edge face down into the channel
    set y [expr { $tile_y + $height + $channel }]
    set orient R0
  } else {
    # Mirrored so that the pins face up into the channel
    set y $tile_y
    set orient MX
  }
  dict for {half name} $halves {
    if { $half == 0 } {
      set x [expr { $place % 2 == 0 ? $x_a : $x_b }]
    } else {
      set x [expr { $place % 2 == 0 ? $x_c : $x_d }]
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
  }
}
