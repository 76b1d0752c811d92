# Frame scheduler: an isolated channel keeps to its reservation, and an
# eligible VC is passed over by at most VCS - 1 frames of its own key.
# Proved by induction with the invariants stated in the harness, at the full
# bucket width. The cover task shows that both cases are reached.
[tasks]
l1_v3 prove
l4_v4 prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
l1_v3: read_slang --top ldg_sched_babble_fv -G LANES=1 -G VCS=3 ldg_pkg.sv ldg_sched.sv ldg_sched_babble_fv.sv
l4_v4: read_slang --top ldg_sched_babble_fv -G LANES=4 -G VCS=4 ldg_pkg.sv ldg_sched.sv ldg_sched_babble_fv.sv
cover: read_slang --top ldg_sched_babble_fv -G LANES=8 -G VCS=3 ldg_pkg.sv ldg_sched.sv ldg_sched_babble_fv.sv
prep -top ldg_sched_babble_fv

[files]
../../rtl/ldg_pkg.sv
../../rtl/ldg_sched.sv
ldg_sched_babble_fv.sv
