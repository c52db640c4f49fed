# Llandeilo-SD timing constraints, ASAP7 units (ps)
set clock_period 2500
set io_max_delay 1000
set io_min_delay 50

# rst_n comes from a register of the SoC's reset logic with only a route between, so it arrives
# sooner after the clock edge than data, and our reset tree has the rest of the cycle
set reset_max_delay 250

# An SoC route at every port: a BUFx2 driver whose input edge takes 20 ps, and 15 fF of wire and
# pin load on every output
set port_driver BUFx2_ASAP7_75t_R
set port_driver_input_transition 20
set port_load 15

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Every port is timed with separate minimum and maximum delays
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# Port loads and drivers
set_driving_cell -lib_cell $port_driver -pin Y \
  -input_transition_rise $port_driver_input_transition \
  -input_transition_fall $port_driver_input_transition [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]

# The SoC asserts and releases rst_n synchronously to clk, so it is timed like data, and so are
# the paths through the clear pins of the registers that drive outputs. A path through a clear pin
# into another register's data pin is false, because that register is either in reset itself or
# holds data that nothing reads before it is written again.
set sta_preset_clear_arcs_enabled 1
set_input_delay -clock clk -max $reset_max_delay [get_ports rst_n]
set_input_delay -clock clk -min $io_min_delay [get_ports rst_n]
set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]
