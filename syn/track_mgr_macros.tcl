# The track macros stand in two rows of four in the middle of the core, with
# their pin edges turned outward to a band of logic above and below. The low
# half of every row word lives in the lower row and the high half in the
# upper row, so each band holds one half of the write data, the depth
# multiplexer and the output buffer. The output buffer macros stand at the
# outer edge of the bands with their pins turned inward. The core width and
# height come from syn/config.mk.
set column_gap 40.0
set row_gap    20.0
set halo       10.0

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

# MACROS BY TILE
set tracks  [dict create]
set buffers [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_row\D*(\d+).*g_column\D*(\d+)} $name -> row column]} {
    error "track_mgr_macros: unexpected macro $name"
  }
  switch -glob -- [$master getName] {
    RM_IHPSG13_1P_2048x64_* { dict set tracks "$row $column" $inst }
    RM_IHPSG13_2P_256x32_*  { dict set buffers $column $inst }
    default { error "track_mgr_macros: unexpected macro [$master getName]" }
  }
}
if {[dict size $tracks] != 8 || [dict size $buffers] != 4} {
  error "track_mgr_macros: expected 8 track and 4 buffer macros"
}

set track_master  [[dict get $tracks "0 0"] getMaster]
set track_width   [expr {[$track_master getWidth] / double($dbu)}]
set track_height  [expr {[$track_master getHeight] / double($dbu)}]
set buffer_master [[dict get $buffers 0] getMaster]
set buffer_width  [expr {[$buffer_master getWidth] / double($dbu)}]
set buffer_height [expr {[$buffer_master getHeight] / double($dbu)}]

# The halo blockages come later, from syn/macro_halo.tcl
proc place_with_halo {inst x y orientation} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}

# TRACK ROWS
# Column 0 of the row word in the lower row, pins down, and column 1 in the
# upper row, mirrored so that its pins face up. Depth tiles run left to right.
set block_width [expr {4 * $track_width + 3 * $column_gap}]
set left        [expr {($core_x0 + $core_x1 - $block_width) / 2}]
set band        [expr {($core_y1 - $core_y0 - 2 * $track_height - $row_gap) / 2}]
set lower_y     [expr {$core_y0 + $band}]
set upper_y     [expr {$lower_y + $track_height + $row_gap}]
for {set row 0} {$row < 4} {incr row} {
  set x [expr {$left + $row * ($track_width + $column_gap)}]
  place_with_halo [dict get $tracks "$row 0"] $x $lower_y R0
  place_with_halo [dict get $tracks "$row 1"] $x $upper_y MX
}

# OUTPUT BUFFER
# Columns 0 and 1 on the bottom edge, pins up, and 2 and 3 on the top edge,
# pins down, centred under and over the track rows.
set pair_width [expr {2 * $buffer_width + $column_gap}]
set buffer_x   [expr {($core_x0 + $core_x1 - $pair_width) / 2}]
set bottom_y   [expr {$core_y0 + $halo}]
set top_y      [expr {$core_y1 - $halo - $buffer_height}]
for {set column 0} {$column < 2} {incr column} {
  set x [expr {$buffer_x + $column * ($buffer_width + $column_gap)}]
  place_with_halo [dict get $buffers $column] $x $bottom_y MX
  place_with_halo [dict get $buffers [expr {$column + 2}]] $x $top_y R0
}
