# Keeps standard cells a halo away from every placed macro. The blockages are
# made after macro placement because the macro placer counts any blockage it
# finds as space taken from its own fixed macros.
set macro_halo 10.0
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  create_blockage -region [list [expr {[$box xMin] / double($dbu) - $macro_halo}] \
                             [expr {[$box yMin] / double($dbu) - $macro_halo}] \
                             [expr {[$box xMax] / double($dbu) + $macro_halo}] \
                             [expr {[$box yMax] / double($dbu) + $macro_halo}]]
}
