source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# The macros bring their supplies up on Metal4 only. Metal5 stripes across each macro pick
# them up and meet the TopMetal1 stripes of the core grid.
set npl_macros [list]
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend npl_macros [[$inst getMaster] getName]
  }
}
if {[llength $npl_macros] > 0} {
  define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -cells [lsort -unique $npl_macros] \
    -halo {0.0 0.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {20.0} -offset {5.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
