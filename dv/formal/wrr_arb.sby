# Proof of ers_wrr_arb: one-hot grant to a requester, work conserving, bounded waiting by the
# other requesters' weights.
[tasks]
n3
n4

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -DFORMAL -G N=3 -G WW=2 --top ers_fv_wrr_arb ers_rr_arb.sv ers_wrr_arb.sv ers_fv_wrr_arb.sv
n4: read_slang -DFORMAL -G N=4 -G WW=2 --top ers_fv_wrr_arb ers_rr_arb.sv ers_wrr_arb.sv ers_fv_wrr_arb.sv
prep -top ers_fv_wrr_arb

[files]
../../rtl/common/ers_rr_arb.sv
../../rtl/common/ers_wrr_arb.sv
ers_fv_wrr_arb.sv
