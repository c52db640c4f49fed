[options]
mode prove

[engines]
abc pdr

[script]
read_slang lsd_pkg.sv lsd_qr_pkg.sv lsd_token_stream_check.sv --top lsd_token_stream_check
prep -top lsd_token_stream_check

[files]
../../../rtl/lsd_pkg.sv
../../../rtl/lsd_qr_pkg.sv
lsd_token_stream_check.sv
