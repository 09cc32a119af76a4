# Frame store clock pin

# Bring the clock in at the middle of the bottom edge, at the foot of the
# central band between the macro columns. Left to the pin placer on 19163f4,
# it stood 418 um from the left corner, and the tree reached the registers at
# 1.25 to 2.41 ns before routing and at 1.04 to 2.56 ns routed. From here it
# took 1.15 to 2.33 ns before routing and 0.96 to 2.41 ns routed.
set die [[ord::get_db_block] getDieArea]
set middle [expr { round([ord::dbu_to_microns [expr { ([$die xMin] + [$die xMax]) / 2 }]]) }]
set_io_pin_constraint -pin_names i_clk -region bottom:[expr { $middle - 50 }]-[expr { $middle + 50 }]
puts "pnr: clock pin kept to the bottom edge, $middle um from the left"
