# 62.4 MHz
set clock_period 16.0256
set clock_uncertainty 0.30

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# chip port delays, max and min
set converter_delays {4.00 0.50}
set radio_delays {4.00 0.50}
set apb_delays {6.00 0.50}
