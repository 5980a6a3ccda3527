# The reset nets leave synthesis unbuffered, one driver for every register, so their slew
# means nothing until placement has buffered them. Until then only data pins are timed.
set ::npl_reset_pins [all_registers -async_pins]
if {[llength $::npl_reset_pins] > 0} {
  set_disable_timing $::npl_reset_pins
}
