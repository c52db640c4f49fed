# Placement buffers the reset, and from there on it is timed like data. The unset also removes
# the SDC's false path from rst_n through the clear pins into data pins, so it is set again here.
unset_path_exceptions -from [get_ports rst_n]
set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]
