# Proof of ers_dbg_cnt (monitor counter bank) at narrow widths: every snapshot equals the
# saturating sum of the period's increments, all ones once the count has overflowed.
[tasks]
lo3hi2
lo2hi3

[options]
mode prove

[engines]
abc pdr

[script]
lo3hi2: read_slang -DFORMAL -G N=2 -G LO_W=3 -G HI_W=2 -G INC_W=2 --top ers_fv_dbg_cnt ers_dbg_cnt.sv ers_fv_dbg_cnt.sv
lo2hi3: read_slang -DFORMAL -G N=2 -G LO_W=2 -G HI_W=3 -G INC_W=2 --top ers_fv_dbg_cnt ers_dbg_cnt.sv ers_fv_dbg_cnt.sv
prep -top ers_fv_dbg_cnt

[files]
../../rtl/dbg/ers_dbg_cnt.sv
ers_fv_dbg_cnt.sv
