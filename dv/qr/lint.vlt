`verilator_config
// The shared package serves every unit, so the QR unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*lsd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*lsd_pkg.sv"
// The local package serves the whole QR unit, so the rsqrt testbench leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*lsd_qr_pkg.sv"
