# Equivalence proof of mutant c11 (dv/mutants/mutants.tsv): the W order list's pop taken
# without its valid, in the data mover's write engine. Run by dv/mutants/run_mutants.py in the
# mutant's folder, where gold is the product and gate the copy with the one line changed.
# The units around the write engine's own logic are identical in both and kept as black boxes;
# the W order list (ers_fifo, whose read takes rd_valid AND rd_ready) stays in the proof. The
# memories are mapped to registers so that every state bit is matched by name. The changed
# net, wq_pop (the list's rd_ready), is not matched: the proof is at what it drives (the list's read and the engine's
# registers).
[gold]
read_slang --keep-hierarchy -F gold/rtl/ers.f gold/dv/mutants/ers_mut_dm_wr_wrap.sv --top ers_mut_dm_wr_wrap
hierarchy -top ers_mut_dm_wr_wrap
blackbox ers_dm_wr_chan* ers_dm_wr_resp* ers_rr_arb* ers_skid* ers_ram_1r1w* ers_fifo$ers_mut_dm_wr_wrap.u_wr.u_wf
prep -top ers_mut_dm_wr_wrap
flatten
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy -F gate/rtl/ers.f gold/dv/mutants/ers_mut_dm_wr_wrap.sv --top ers_mut_dm_wr_wrap
hierarchy -top ers_mut_dm_wr_wrap
blackbox ers_dm_wr_chan* ers_dm_wr_resp* ers_rr_arb* ers_skid* ers_ram_1r1w* ers_fifo$ers_mut_dm_wr_wrap.u_wr.u_wf
prep -top ers_mut_dm_wr_wrap
flatten
memory_map
opt_clean

[match *]
gold-nomatch u_wr.wq_pop
gate-nomatch u_wr.wq_pop
gold-nomatch u_wr.u_wq.rd_ready
gate-nomatch u_wr.u_wq.rd_ready

[strategy sat]
use sat
depth 5
