# LDPC decoder timing constraints, ASAP7 units (ps)
set clock_period 2500
set io_max_delay 1000
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Every port is timed with separate minimum and maximum delays
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# The reset is released synchronously by the SoC and buffered in layout, so it is timed like data
set_input_delay -clock clk -max $io_max_delay [get_ports rst_n]
set_input_delay -clock clk -min $io_min_delay [get_ports rst_n]
