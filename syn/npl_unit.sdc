set clock_period 16.03

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.30 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# unit boundary budget
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk $data_inputs
set_input_delay -min 0.20 -clock clk $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 0.20 -clock clk [all_outputs]
set_input_delay -max 1.00 -clock clk [get_ports rst_n]
set_input_delay -min 0.20 -clock clk [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.010 [all_outputs]

# rst_n reaches only asynchronous clear pins, whose release the top synchronizes
set_false_path -from [get_ports rst_n]
