`verilator_config
// The chained bench does not look at the LLR sink's stall flag, which it uses for the bits
lint_off -rule UNUSEDSIGNAL -file "dv/tb/lsd_axis_sink.sv" -match "*'stalled'*"
// The decoder's input checker declares parameters and meta fields that it does not check yet
lint_off -rule UNUSEDPARAM -file "rtl/ldpc/lsd_ldpc_input_checker.sv"
lint_off -rule UNUSEDSIGNAL -file "rtl/ldpc/lsd_ldpc_input_checker.sv"
