`verilator_config
// The input unit's checker declares parameters and meta fields that it does not check yet, which
// would stop the testbench build under -Wall
lint_off -rule UNUSEDPARAM -file "rtl/ldpc/lsd_ldpc_input_checker.sv"
lint_off -rule UNUSEDSIGNAL -file "rtl/ldpc/lsd_ldpc_input_checker.sv"
