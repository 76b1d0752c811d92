# Transmit credit: never negative or past the region, and room for a full
# frame whenever a VC may start one. Proved by induction.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top ldg_link_tx_credit_fv ldg_pkg.sv ldg_link_tx_credit.sv ldg_link_tx_credit_fv.sv
prep -top ldg_link_tx_credit_fv

[files]
../../rtl/ldg_pkg.sv
../../rtl/ldg_link_tx_credit.sv
ldg_link_tx_credit_fv.sv
