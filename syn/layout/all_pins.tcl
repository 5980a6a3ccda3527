# Every pin is timed again from placement on. The floorplan may have removed a driver
# (tie cells are split by then), so drivers are found again by name.
if {[info exists ::npl_reset_pins]} {
  unset_disable_timing $::npl_reset_pins
  foreach name $::npl_driver_names {
    set pin [get_pins -quiet $name]
    if {[llength $pin] > 0} {
      unset_disable_timing $pin
    }
  }
}
