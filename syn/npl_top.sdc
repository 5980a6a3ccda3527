set clock_period 16.03

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.30 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# converter samples
set_input_delay -max 4.00 -clock clk [get_ports {adc_i[*] adc_q[*]}]
set_input_delay -min 0.50 -clock clk [get_ports {adc_i[*] adc_q[*]}]

# radio control
set radio_outputs [get_ports {rx_en rx_gain[*] tx_chip[*] tx_active xtal_trim[*]}]
set_output_delay -max 4.00 -clock clk $radio_outputs
set_output_delay -min 0.50 -clock clk $radio_outputs

# apb
set apb_inputs [get_ports {psel penable pwrite paddr[*] pwdata[*]}]
set apb_outputs [get_ports {prdata[*] pready pslverr}]
set_input_delay -max 6.00 -clock clk $apb_inputs
set_input_delay -min 0.50 -clock clk $apb_inputs
set_output_delay -max 6.00 -clock clk $apb_outputs
set_output_delay -min 0.50 -clock clk $apb_outputs
set_output_delay -max 6.00 -clock clk [get_ports irq]
set_output_delay -min 0.50 -clock clk [get_ports irq]

# reset
set_input_delay -max 2.00 -clock clk [get_ports rst_n]
set_input_delay -min 0.50 -clock clk [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_load 0.020 [all_outputs]

# rst_n clears the reset synchronizer asynchronously and is released through it
set_false_path -from [get_ports rst_n]
