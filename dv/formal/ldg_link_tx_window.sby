# Retry window: size, forward progress, stale NACKs and the ACK timeout
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang --top ldg_link_tx_window_fv ldg_pkg.sv ldg_link_tx_window.sv ldg_link_tx_window_fv.sv
prep -top ldg_link_tx_window_fv

[files]
../../rtl/ldg_pkg.sv
../../rtl/ldg_link_tx_window.sv
ldg_link_tx_window_fv.sv
