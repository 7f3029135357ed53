# Proof of ers_credit: count within MAX, avail exactly count < MAX, count steps by take minus
# give, reset state; MAX of 1, a power of two, one less than a power of two, and the data
# mover's eight outstanding writes.
[tasks]
m1
m3
m4
m8

[options]
mode prove

[engines]
abc pdr

[script]
m1: read_slang -DFORMAL -G MAX=1 --top ers_fv_credit ers_credit.sv ers_fv_credit.sv
m3: read_slang -DFORMAL -G MAX=3 --top ers_fv_credit ers_credit.sv ers_fv_credit.sv
m4: read_slang -DFORMAL -G MAX=4 --top ers_fv_credit ers_credit.sv ers_fv_credit.sv
m8: read_slang -DFORMAL -G MAX=8 --top ers_fv_credit ers_credit.sv ers_fv_credit.sv
prep -top ers_fv_credit

[files]
../../rtl/common/ers_credit.sv
ers_fv_credit.sv
