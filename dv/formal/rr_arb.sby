# Proof of ers_rr_arb: one-hot grant to a requester, work conserving, bounded waiting.
[tasks]
n3
n4

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -DFORMAL -G N=3 --top ers_fv_rr_arb ers_rr_arb.sv ers_fv_rr_arb.sv
n4: read_slang -DFORMAL -G N=4 --top ers_fv_rr_arb ers_rr_arb.sv ers_fv_rr_arb.sv
prep -top ers_fv_rr_arb

[files]
../../rtl/common/ers_rr_arb.sv
ers_fv_rr_arb.sv
