set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# MACRO SIZE
set master ""
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    set master [$inst getMaster]
  }
}
if { $master == "" } {
  puts "no patch RAM macro found"
  exit 1
}
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# COLUMNS
# The M4 tracks are 48 nm apart from 12 nm, so the pins of an unrotated macro
# stay on them as long as its y is a multiple of 48 nm.
set track 0.048
set gap 2.4
set column [expr {4 * $height + 3 * $gap}]
if { $column > $core_uy - $core_ly } {
  puts "patch RAM column of $column um does not fit the core"
  exit 1
}
set bottom [expr {ceil(($core_ly + ($core_uy - $core_ly - $column) / 2) / $track) * $track}]

# Banks 0 and 1 on the left with the pins on their right edge (MY), banks 2
# and 3 on the right with the pins on their left edge (R0)
set macro_name {g_image\[%d\].g_bank\[%d\].u_ram.g_macro.g_row_tile\[0\].g_col_tile\[0\].g_128x64.u_macro}
foreach bank {0 1 2 3} {
  if { $bank < 2 } {
    set x $core_lx
    set orient MY
  } else {
    set x [expr {$core_ux - $width}]
    set orient R0
  }
  foreach image {0 1} {
    set slot [expr {2 * ($bank % 2) + $image}]
    set y [expr {$bottom + $slot * ($height + $gap)}]
    place_macro -macro_name [format $macro_name $image $bank] \
      -location [list [format %.3f $x] [format %.3f $y]] -orientation $orient
  }
}
