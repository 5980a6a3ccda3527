source [file join [file dirname [info script]] npl_clock.sdc]

# converter samples
set converter_inputs [get_ports {adc_i[*] adc_q[*]}]
set_input_delay -max [lindex $converter_delays 0] -clock clk $converter_inputs
set_input_delay -min [lindex $converter_delays 1] -clock clk $converter_inputs

# radio control
set radio_outputs [get_ports {rx_en rx_gain[*] tx_chip[*] tx_active xtal_trim[*]}]
set_output_delay -max [lindex $radio_delays 0] -clock clk $radio_outputs
set_output_delay -min [lindex $radio_delays 1] -clock clk $radio_outputs

# apb
set apb_inputs [get_ports {psel penable pwrite paddr[*] pwdata[*]}]
set apb_outputs [get_ports {prdata[*] pready pslverr irq}]
set_input_delay -max [lindex $apb_delays 0] -clock clk $apb_inputs
set_input_delay -min [lindex $apb_delays 1] -clock clk $apb_inputs
set_output_delay -max [lindex $apb_delays 0] -clock clk $apb_outputs
set_output_delay -min [lindex $apb_delays 1] -clock clk $apb_outputs

# reset
set_input_delay -max 2.00 -clock clk [get_ports rst_n]
set_input_delay -min 0.50 -clock clk [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_load 0.020 [all_outputs]

# In the top rst_n clears only the reset synchronizer, asynchronously, and its release reaches
# the units through the synchronizer's registers, which are timed as paths between registers.
set_false_path -from [get_ports rst_n]
