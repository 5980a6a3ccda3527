# The SRAMs are placed in pairs at the middle of the core, the lower pair as drawn and the
# upper pair mirrored, so that every pin edge faces open core. Stacked in a column, a macro's
# pins lie in a channel that is open at one end only, and global routing overflowed there.
lassign $::env(MACRO_PLACE_HALO) npl_halo_x npl_halo_y
set npl_block [ord::get_db_block]
set npl_core [$npl_block getCoreArea]
set npl_centre_x [ord::dbu_to_microns [expr {([$npl_core xMin] + [$npl_core xMax]) / 2}]]
set npl_centre_y [ord::dbu_to_microns [expr {([$npl_core yMin] + [$npl_core yMax]) / 2}]]

set npl_macros {}
set npl_width 0
set npl_height 0
foreach inst [$npl_block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend npl_macros [list [$inst getName] $inst]
    set npl_width [expr {max($npl_width, [ord::dbu_to_microns [[$inst getMaster] getWidth]])}]
    set npl_height [expr {max($npl_height, [ord::dbu_to_microns [[$inst getMaster] getHeight]])}]
  }
}
set npl_macros [lsort -index 0 $npl_macros]
set npl_columns [expr {([llength $npl_macros] + 1) / 2}]

set npl_left [expr {$npl_centre_x - ($npl_columns * ($npl_width + 2 * $npl_halo_x)) / 2.0 + $npl_halo_x}]
set npl_lower [expr {$npl_centre_y - $npl_height - $npl_halo_y}]
set npl_upper [expr {$npl_centre_y + $npl_halo_y}]

set npl_index 0
foreach entry $npl_macros {
  lassign $entry name inst
  set column [expr {$npl_index % $npl_columns}]
  set x [expr {$npl_left + $column * ($npl_width + 2 * $npl_halo_x)}]
  if {$npl_index < $npl_columns} {
    place_macro -macro_name $name -location [list $x $npl_lower] -orientation R0
  } else {
    place_macro -macro_name $name -location [list $x $npl_upper] -orientation MX
  }
  $inst setPlacementStatus LOCKED
  incr npl_index
}
