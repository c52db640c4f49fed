# Llandeilo-SD layout constraints, ASAP7 units (ps)
set clock_period 2500
set io_max_delay 1000
set io_min_delay 50

# rst_n comes from a register of the SoC's reset logic with only a route between, so it arrives
# sooner after the clock edge than data, and our reset tree has the rest of the cycle
set reset_max_delay 250

# An SoC route at every port, as in synthesis: a BUFx2 driver whose input edge takes 20 ps, and
# 15 fF of wire and pin load on every output
set port_driver BUFx2_ASAP7_75t_R
set port_driver_input_transition 20
set port_load 15

create_clock -name clk -period $clock_period [get_ports clk]

# Hold keeps 30 ps rather than the 100 ps of synthesis. It is checked on one
# clock edge, where jitter cancels, against the skew of the built tree.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 30 [get_clocks clk]

# The ports face registers of the SoC, or of the next unit, on a tree balanced
# to ours. Port delays therefore count from the clock as it reaches one of our
# registers, at each corner. Before the tree the clock is ideal and these are
# the constraints of synthesis.
set reference_register [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0]
set reference [get_pins -of_objects $reference_register -filter "is_clock == 1"]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -reference_pin $reference -max $io_max_delay $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $io_min_delay $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $io_max_delay [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $io_min_delay [all_outputs]

# Port loads and drivers
set_driving_cell -lib_cell $port_driver -pin Y \
  -input_transition_rise $port_driver_input_transition \
  -input_transition_fall $port_driver_input_transition [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]

# Reset, asserted and released synchronously by the SoC. The paths through the clear pins of the
# registers that drive outputs are timed (platform.tcl turns the clear arcs on in every step). A
# path through a clear pin into another register's data pin is false, because that register is
# either in reset itself or holds data that nothing reads before it is written again.
set_input_delay -clock clk -reference_pin $reference -max $reset_max_delay [get_ports rst_n]
set_input_delay -clock clk -reference_pin $reference -min $io_min_delay [get_ports rst_n]
set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]
