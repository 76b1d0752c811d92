# Retry window: size, forward progress, stale NACKs, ACKs and NACKs outside
# the window, and the ACK timeout, for ACK and NACK numbers of any value.
# The unit's own assertions are read and proved too. Proved unbounded.
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define --top ldg_link_tx_window_fv ldg_pkg.sv ldg_link_tx_window.sv ldg_link_tx_window_fv.sv
prep -top ldg_link_tx_window_fv

[files]
../../rtl/ldg_pkg.sv
../../rtl/ldg_link_tx_window.sv
ldg_link_tx_window_fv.sv
