`verilator_config
// The package lists every format of the specification, and not every unit reads each constant
lint_off -rule UNUSEDPARAM -file "rtl/ldpc/lsd_ldpc_pkg.sv"
