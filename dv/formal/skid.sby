# Proof of ers_skid: order, no loss or duplication, at most two beats held, valid and data held
# while not taken.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -G W=3 --top ers_fv_skid ers_skid.sv ers_fv_skid.sv
prep -top ers_fv_skid

[files]
../../rtl/common/ers_skid.sv
ers_fv_skid.sv
