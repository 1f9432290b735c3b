# The twelve macros of the detection store are all 784 um wide. They stand in
# four rows of three: the four run buffers and two mark macros in the outer
# rows, pins turned inward, and the other six mark macros back to back in the
# middle, so every pin edge faces one of two logic bands. The rows are
# centred, and the core width and height come from syn/config.mk.
set column_gap 30.0
set edge_gap   20.0
set pair_gap   10.0

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

# MACROS BY SIZE
set buffers {}
set marks   {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  switch -glob -- [$master getName] {
    RM_IHPSG13_1P_1024x64_* { lappend buffers $inst }
    RM_IHPSG13_1P_64x64_*   { lappend marks $inst }
    default { error "det_store_macros: unexpected macro [$master getName]" }
  }
}
if {[llength $buffers] != 4 || [llength $marks] != 8} {
  error "det_store_macros: expected 4 buffer and 8 mark macros"
}
set buffers [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $buffers]
set marks   [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $marks]

set width       [expr {[[[lindex $buffers 0] getMaster] getWidth] / double($dbu)}]
set big_height  [expr {[[[lindex $buffers 0] getMaster] getHeight] / double($dbu)}]
set mark_height [expr {[[[lindex $marks 0] getMaster] getHeight] / double($dbu)}]
set row_width   [expr {3 * $width + 2 * $column_gap}]
set left        [expr {($core_x0 + $core_x1 - $row_width) / 2}]

# ROWS
# Bottom row pins up, second row pins down, third row pins up, top row pins
# down, where the shorter mark macros share the pin edge of the buffer.
# Both bands get the same height.
set bottom_y [expr {$core_y0 + $edge_gap}]
set top_y    [expr {$core_y1 - $edge_gap}]
set band     [expr {($top_y - $bottom_y - 2 * $big_height - 2 * $mark_height - $pair_gap) / 2}]
set second_y [expr {$bottom_y + $big_height + $band}]
set third_y  [expr {$second_y + $mark_height + $pair_gap}]

set rows [list \
  [list $bottom_y MX [lrange $buffers 0 2]] \
  [list $second_y R0 [lrange $marks 0 2]] \
  [list $third_y  MX [lrange $marks 3 5]] \
  [list [expr {$top_y - $big_height}] R0 [list [lindex $buffers 3] [lindex $marks 6] [lindex $marks 7]]]]
foreach row $rows {
  lassign $row y orientation insts
  set x $left
  foreach inst $insts {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    set x [expr {$x + $width + $column_gap}]
  }
}
