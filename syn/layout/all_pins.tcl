# reset pins timed again from placement on
if {[info exists ::npl_reset_pins] && [llength $::npl_reset_pins] > 0} {
  unset_disable_timing $::npl_reset_pins
}
