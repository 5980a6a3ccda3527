# Resets, soft resets and other nets of over a thousand loads leave synthesis unbuffered,
# so their delays mean nothing until placement has buffered them. Until then only the
# data paths are timed, and the floorplan does not size cells for these nets.
set ::npl_driver_names {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set terms [$net getITerms]
  if {[llength $terms] <= 1000} {
    continue
  }
  foreach term $terms {
    if {[$term isOutputSignal]} {
      lappend ::npl_driver_names "[[$term getInst] getName]/[[$term getMTerm] getName]"
    }
  }
}
set_disable_timing [all_registers -async_pins]
foreach name $::npl_driver_names {
  set_disable_timing [get_pins $name]
}
