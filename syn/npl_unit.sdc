source [file join [file dirname [info script]] npl_clock.sdc]

# A signal between two units is due at the unit boundary a share of the period after the edge.
# Its driver gets that share, as the output delay is the rest of the period, and every receiver
# gets the rest, so the two budgets of a path through two units add up to the period. Signals
# that pass logic from one of the driving unit's inputs take a share past that input's. The last
# entries are ports of parts of a unit that are synthesized alone for their figures.
set registered_share 0.20
set unit_shares {
  fe_stat          0.40
  fp_busy          0.30
  fp_cir_bank      0.30
  fp_cir_rd        0.30
  fp_cir_row       0.30
  hif_fifo_free    0.40
  key_ready        0.30
  key_stat         0.30
  key_zeroizing    0.30
  pay_stat         0.30
  pay_tx_last      0.30
  pay_tx_rdy       0.30
  rrc_busy         0.30
  rrc_msg_sel      0.30
  rrc_sess_run     0.30
  rrc_stat         0.30
  rrc_trim_hold    0.30
  sfd_frame_active 0.30
  sts_tx_primed    0.30
  sts_tx_rdy       0.30
  trk_ppm_src      0.30
  tx_busy          0.30
  tx_stat          0.30
  tx_status        0.30

  trk_drift_rate   0.30
  rrc_key_req      0.35
  sfd_data_sym     0.45
  pay_rx_rdata     0.45
  hif_txbuf_rdata  0.45
  rrc_msg_rdata    0.45
  tx_pay_rd        0.45
  tx_sts_rd        0.45
  key_sts_gnt      0.50
  key_rrc_gnt      0.65
  pay_tx_bit       0.70

  seq_key_stop     0.30
  value            0.45
}

# unit boundary
# rst_n is the synchronized reset, so it arrives as a registered signal, and recovery and
# removal of every asynchronous clear are timed against it. For hold a signal may change at
# the edge, and the receiver alone allows for the clock uncertainty, so outputs carry the
# uncertainty as their minimum delay.
set_input_delay -max [expr {$registered_share * $clock_period}] -clock clk [all_inputs -no_clocks]
set_input_delay -min 0.00 -clock clk [all_inputs -no_clocks]
set_output_delay -max [expr {(1 - $registered_share) * $clock_period}] -clock clk [all_outputs]
set_output_delay -min $clock_uncertainty -clock clk [all_outputs]
foreach {name share} $unit_shares {
  set inputs [get_ports -quiet -filter {direction == input} $name]
  set outputs [get_ports -quiet -filter {direction == output} $name]
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$share * $clock_period}] -clock clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {(1 - $share) * $clock_period}] -clock clk $outputs
  }
}

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# chip ports, with the top's delays
# rrc_rx_on also drives rx_en, and its share of the period is the tighter of the two.
foreach {delays direction names} [list \
    $converter_delays input {adc_i adc_q} \
    $radio_delays output {fe_gain trk_trim tx_chip tx_active} \
    $apb_delays input {psel penable pwrite paddr pwdata} \
    $apb_delays output {prdata pready pslverr irq}] {
  set ports [get_ports -quiet -filter "direction == $direction" $names]
  if {[llength $ports] == 0} {
    continue
  }
  lassign $delays max min
  if {$direction eq "input"} {
    set_input_delay -max $max -clock clk $ports
    set_input_delay -min $min -clock clk $ports
    set_driving_cell -lib_cell sg13g2_buf_4 -pin X $ports
  } else {
    set_output_delay -max $max -clock clk $ports
    set_output_delay -min $min -clock clk $ports
    set_load 0.020 $ports
  }
}
