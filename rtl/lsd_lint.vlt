`verilator_config
// The package lists every format of the design document, and not every unit reads each constant
lint_off -rule UNUSEDPARAM -file "rtl/lsd_pkg.sv"
// cfg_legal reads only the fields that have an illegal range
lint_off -rule UNUSEDSIGNAL -file "rtl/lsd_pkg.sv" -match "*'cfg'*"
// The dispatcher runs on its fixed schedule and needs no valid bit from the store
lint_off -rule UNUSEDSIGNAL -file "rtl/lsd_top.sv" -match "*'store_valid'*"
// The QR schedule knows when each reciprocal square root returns, so only the checker reads the tag
lint_off -rule UNUSEDSIGNAL -file "rtl/lsd_qr.sv" -match "*'rsqrt_rsp_*'*"
// Every vector-path unit takes the same parameters, and the dispatcher does not need the depth
lint_off -rule UNUSEDPARAM -file "rtl/lsd_dispatch.sv" -match "*'STORE_DEPTH'*"
// Reduced builds with fewer subcarriers ignore the upper index bits, which must then be zero
lint_off -rule UNUSEDSIGNAL -file "rtl/lsd_chan_store.sv" -match "*'store_rd_subcarrier'*"
