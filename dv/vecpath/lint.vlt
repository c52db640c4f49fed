`verilator_config
// The shared package serves every unit, so a single unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*lsd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*lsd_pkg.sv"
