# Asynchronous FIFO with unrelated clocks: order, nothing lost or doubled, and
# order with resets of either side at any time. The proof is bounded at 24
# steps of the solver's global clock, in which either clock may rise at most
# every other step.
[tasks]
steady
resets

[options]
mode bmc
depth 24
multiclock on

[engines]
smtbmc yices

[script]
steady: read_slang --top ldg_async_fifo_fv -G LATE_RESETS=0 ldg_sync.sv ldg_async_fifo.sv ldg_async_fifo_fv.sv
resets: read_slang --top ldg_async_fifo_fv -G LATE_RESETS=1 ldg_sync.sv ldg_async_fifo.sv ldg_async_fifo_fv.sv
prep -top ldg_async_fifo_fv

[files]
../../rtl/ldg_sync.sv
../../rtl/ldg_async_fifo.sv
ldg_async_fifo_fv.sv
