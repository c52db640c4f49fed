# Placement buffers the reset, and from there on it is timed like data
unset_path_exceptions -from [get_ports rst_n]
set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]
