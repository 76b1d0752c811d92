# Round-robin arbiter: grants, and a bound on waiting, unbounded proof
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ldg_vc_rr_arbiter_fv ldg_vc_rr_arbiter.sv ldg_vc_rr_arbiter_fv.sv
prep -top ldg_vc_rr_arbiter_fv

[files]
../../rtl/ldg_vc_rr_arbiter.sv
ldg_vc_rr_arbiter_fv.sv
