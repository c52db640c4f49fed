`verilator_config
// The shared package serves every unit, so a single unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*lsd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*lsd_pkg.sv"
// Assertions sample rst_n for disable iff, which is not a synchronous reset of any flop
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
