`verilator_config
// The synthesis branch binds no checkers, so with a reduced depth the upper subcarrier bits,
// which only the checker reads, are left unused
lint_off -rule UNUSEDSIGNAL -file "*lsd_chan_store.sv" -match "*store_rd_subcarrier*"
