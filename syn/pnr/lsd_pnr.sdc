# Llandeilo-SD layout constraints, ASAP7 units (ps)
set clock_period 2500
set io_max_delay 1000
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]

# The ports face registers of the SoC, or of the next unit, that hang on a tree
# balanced to ours, so port delays are given against a virtual copy of the
# clock that arrives with our tree. Before the tree both clocks are ideal and
# the constraints are those of synthesis.
create_clock -name clk_io -period $clock_period

# Hold keeps 30 ps rather than the 100 ps of synthesis. It is checked on one
# clock edge, where jitter cancels, against the skew of the built tree.
set_clock_uncertainty -setup 100 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 30 [get_clocks {clk clk_io}]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_io -max $io_max_delay $data_inputs
set_input_delay -clock clk_io -min $io_min_delay $data_inputs
set_output_delay -clock clk_io -max $io_max_delay [all_outputs]
set_output_delay -clock clk_io -min $io_min_delay [all_outputs]

# Reset, released synchronously by the SoC
set_input_delay -clock clk_io -max $io_max_delay [get_ports rst_n]
set_input_delay -clock clk_io -min $io_min_delay [get_ports rst_n]
