# Receiver sequence acceptance: every frame handed on is the next in sequence
# and handed on once, and ACK and NACK cover only frames handed on, for any
# stream of rows and link resets. The unit's own assertions are read too.
# Proved unbounded.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ldg_link_rx_request -G VCS=1 ldg_pkg.sv ldg_link_rx_request.sv
read_slang --no-synthesis-define --top ldg_link_rx_seq_fv ldg_pkg.sv ldg_link_rx_seq.sv ldg_link_rx_seq_fv.sv
prep -top ldg_link_rx_seq_fv

[files]
../../rtl/ldg_pkg.sv
../../rtl/ldg_link_rx_seq.sv
../../rtl/ldg_link_rx_request.sv
ldg_link_rx_seq_fv.sv
