`verilator_config
// The shared package holds constants for every unit, so most are unused in this area's builds
lint_off -rule UNUSEDPARAM -file "*/lsd_pkg.sv"
// cfg_legal reads only the fields it checks
lint_off -rule UNUSEDSIGNAL -file "*/lsd_pkg.sv"
// Testbench arithmetic runs on int and is cut to register widths where it is used
lint_off -rule WIDTHEXPAND -file "*dv/jobs/tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/jobs/tb_*.sv"
// Testbench model functions take whole bus words and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*dv/jobs/tb_*.sv"
