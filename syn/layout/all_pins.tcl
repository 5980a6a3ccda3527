# Every pin is timed again from placement on. Repair may have resized or removed a cell
# since the floorplan hook, and tie cells are split by then, so the pins are found again.
if {[info exists ::npl_driver_names]} {
  unset_disable_timing [all_registers -async_pins]
  foreach name $::npl_driver_names {
    set pin [get_pins -quiet $name]
    if {[llength $pin] > 0} {
      unset_disable_timing $pin
    }
  }
}
