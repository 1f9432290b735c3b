# The lanes stand in two rows of four at the top and bottom of the core. The
# lower row keeps its pin edge up and the upper row is mirrored, so that
# every lane's pins face the band of engine logic between the rows. The
# engine's own pins go on the left and right edges. The core comes from
# syn/config.mk.
set column_gap 20.0
set halo       10.0
set min_band   200.0

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

# LANES BY INDEX
set lanes [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[$master getName] ne "ovf_lane" || ![regexp {g_lane\D*(\d+)} $name -> index]} {
    error "mx_engine_macros: unexpected macro $name ([$master getName])"
  }
  dict set lanes $index $inst
}
if {[dict size $lanes] != 8} {
  error "mx_engine_macros: expected 8 lanes, found [dict size $lanes]"
}

set lane_master [[dict get $lanes 0] getMaster]
set lane_width  [expr {[$lane_master getWidth] / double($dbu)}]
set lane_height [expr {[$lane_master getHeight] / double($dbu)}]

# ROWS
set row_width [expr {4 * $lane_width + 3 * $column_gap}]
set left      [expr {($core_x0 + $core_x1 - $row_width) / 2}]
set lower_y   [expr {$core_y0 + $halo}]
set upper_y   [expr {$core_y1 - $halo - $lane_height}]
set band      [expr {$upper_y - $lower_y - $lane_height - 2 * $halo}]
if {$left < $core_x0 + $halo || $band < $min_band} {
  error "mx_engine_macros: lanes of $lane_width x $lane_height um leave a band of $band um"
}
for {set column 0} {$column < 4} {incr column} {
  set x [expr {$left + $column * ($lane_width + $column_gap)}]
  place_macro -macro_name [[dict get $lanes $column] getName] \
    -location [list $x $lower_y] -orientation R0
  place_macro -macro_name [[dict get $lanes [expr {$column + 4}]] getName] \
    -location [list $x $upper_y] -orientation MX
}
