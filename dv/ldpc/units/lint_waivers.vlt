`verilator_config
// Testbench arithmetic runs on int and random words, cut to port widths where it is used
lint_off -rule WIDTHEXPAND -file "*dv/ldpc/units/tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/ldpc/units/tb_*.sv"
// Testbench models take whole words and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*dv/ldpc/units/tb_*.sv"
