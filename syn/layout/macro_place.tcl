# The automatic macro placer took over a quarter of an hour on the top. The SRAMs are
# stacked instead in columns from the lower left corner of the core, in the order of
# their names so that the banks of a unit sit together. Their pins lie on the lower edge,
# so each macro keeps a channel of twice the halo below it.
lassign $::env(MACRO_PLACE_HALO) npl_halo_x npl_halo_y
set npl_block [ord::get_db_block]
set npl_core [$npl_block getCoreArea]
set npl_left [expr {[ord::dbu_to_microns [$npl_core xMin]] + $npl_halo_x}]
set npl_bottom [expr {[ord::dbu_to_microns [$npl_core yMin]] + 2 * $npl_halo_y}]
set npl_top [ord::dbu_to_microns [$npl_core yMax]]

set npl_macros {}
foreach inst [$npl_block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend npl_macros [list [$inst getName] $inst]
  }
}

set npl_x $npl_left
set npl_y $npl_bottom
set npl_column_width 0
foreach entry [lsort -index 0 $npl_macros] {
  lassign $entry name inst
  set width [ord::dbu_to_microns [[$inst getMaster] getWidth]]
  set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
  if {$npl_y + $height + $npl_halo_y > $npl_top && $npl_y > $npl_bottom} {
    set npl_x [expr {$npl_x + $npl_column_width + 2 * $npl_halo_x}]
    set npl_y $npl_bottom
    set npl_column_width 0
  }
  place_macro -macro_name $name -location [list $npl_x $npl_y] -orientation R0
  $inst setPlacementStatus LOCKED
  set npl_y [expr {$npl_y + $height + 2 * $npl_halo_y}]
  set npl_column_width [expr {max($npl_column_width, $width)}]
}
