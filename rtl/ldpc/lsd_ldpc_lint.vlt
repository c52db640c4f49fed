`verilator_config
// The package lists every format of the specification, and not every unit reads each constant
lint_off -rule UNUSEDPARAM -file "rtl/ldpc/lsd_ldpc_pkg.sv"
// Each code helper of the package reads only the length or only the rate of its argument
lint_off -rule UNUSEDSIGNAL -file "rtl/ldpc/lsd_ldpc_pkg.sv" -match "*function variable*"
// The table's port code_index is named as its interface gives it, beside the package function
lint_off -rule VARHIDDEN -file "rtl/ldpc/lsd_ldpc_code_rom.sv" -match "*code_index*"
