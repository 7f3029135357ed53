Codeword buffer and corrector (ers_cbuf)
========================================

Function
--------

The buffer holds each decode codeword from its arrival until its release, and releases the
codewords in arrival order, corrected with the errata values of the Chien search when the
decision is ok and unmodified otherwise, with one status record per codeword. Decisions and
errata rows come independently: each in codeword order, a codeword's decision before, between
or after its errata rows (Architecture, Decode pipeline and latency budget, Decision scan). A
codeword's first row leaves once its decision and that row's errata values are in, each later
row once its values are in. It is the delay RAM and correction
block of "Design and Implementation of 100 Gbps Reed-Solomon Decoders" (section 3.2.4, the
Delay_RAM and its output-address generator; section 4.1.2.2, the Correction_Block), with
``N_SLOTS`` codeword slots in one 1R1W RAM and an errata store. As in the thesis's
output-address generator, the read row of Chien position ``i`` is the reversal
``(n+z-1-i)/P``, which is the arrival row, so the rows leave in ascending order and no second
reversal is needed for the ascending AXI writes.

Files: ``rtl/cbuf/ers_cbuf.sv`` (RAMs, record FIFO, wiring), ``ers_cbuf_fill.sv`` (fill side:
slot ring, write address, slot table), ``ers_cbuf_ewr.sv`` (errata store write side, row
availability), ``ers_cbuf_rel.sv`` (decision store, release sequencer, lane valid flags,
records), ``ers_cbuf_out.sv`` (correction stage and output FIFO). Checkers: ``dv/sva/ers_cbuf_chk.sv``, bound by
``dv/sva/ers_cbuf_bind.sv``.

Interfaces
----------

==========  =================  ================================================================
port        interface          use
==========  =================  ================================================================
in          ers_sym_if.dst     decode stream (branch of the eager fork shared with the syndrome
                               computer and the erasure unit): ``sym`` and ``eof``; ``ctx`` of
                               the ``eof`` beat
errata      ers_errata_if.dst  errata rows of the Chien search, in codeword and row order
dec         ers_dec_if.dst     decisions, in codeword order, at any time relative to the rows
prof        ers_prof_if.user   ``cfg.n``, ``cfg.punct`` and ``pad`` of the released codeword
out         ers_sym_if.src     corrected codewords in arrival order; ``lane_vld`` 0 on pad and
                               punctured lanes (symbols 0 there), ``era`` 0
rec         ers_rec_if.src     one ``status_rec_t`` per codeword, in release order
==========  =================  ================================================================

``in.ready``, ``errata.ready`` and ``dec.ready`` are registers; ``out`` and ``rec`` come from
FIFOs. Because the decode stream reaches the buffer through an eager fork, the fill may run a
beat ahead of or behind the syndrome computer; the buffer depends only on the order of
codewords, never on that alignment. Errata rows and decisions are paired with buffered
codewords by order (the Chien search keeps the arrival order): decision number ``j`` and the
``j``-th codeword with errata rows are the ``j``-th codeword filled. The row index and context on
those interfaces are compared with the buffer's own order by the bound checker only.
``dec.ready`` is low only while ``N_SLOTS`` decided codewords wait for their release.

Structure
---------

Fill. Codewords take the slots in ring order; beat ``b`` is written to row ``b`` of the slot in
the cycle of its handshake (arrival order). The slot table keeps each codeword's context and
last row index from its ``eof`` beat (``discard`` and ``last_cw`` may rise within a codeword).
A slot is refilled behind its own release: the fill enters a slot only once its previous
occupant's release has started, and while that release runs the fill writes row ``w`` only
after the release has read it (read row ``> w``). ``in.ready`` is computed from the next fill
position, the next slot occupancy and the release's next-state values and registered.

Errata store. ``E_SLOTS = 2`` codeword areas of ``ceil(1023/P)`` rows, filled like the slots:
row ``b`` of a codeword's errata to row ``b`` of its area, an area refilled behind its own
release, ``errata.ready`` registered the same way. The writer keeps a signed lead: codewords
whose rows are all written minus codewords whose release is done. A lead of ``E_SLOTS`` means
the codeword being released holds the write area, and the writer stays behind its read row; a
negative lead means the release has passed codewords whose rows it did not need (a discarded
codeword reads no errata row) and which have not all come yet; their rows are still written,
into their own areas. Row ``b`` of the codeword being released is readable when it was written
in an earlier cycle: the lead is positive, or it is zero (the writer is on that codeword) and
the writer's row is past ``b``. Two areas suffice for full rate: one codeword is released while
the next one's rows arrive.

Decision store. One entry per slot (decision, reason, counts): decision ``j`` belongs to the
codeword of slot ``j mod N_SLOTS`` (the fill takes the slots in ring order from reset, and
decisions come in codeword order). A decision is stored at its handshake unless the release
uses it in that cycle (its first row waits for it, or its release starts in that cycle); the
entry is freed when the release of its codeword starts. ``dec.ready`` is the registered
"next decision's entry is free".

Release. A release starts when no release is active and no decision is owed (below), the
oldest unreleased codeword is filled, its errata row 0 is readable, and the output and record
FIFOs have room; row 0 is not needed for a discarded codeword or one whose stored decision is
not ok. The release reads rows ``0..B-1`` of the slot and of the errata area, one a cycle; row
``b > 0`` is issued once its errata row is readable (not needed once the decision is known not
ok). Each row carries its lane valid flags: lane ``l`` with position ``i = n+z-1-b*P-l`` is
valid when ``p <= i < n`` (the front pad and the punctured parity are dropped).

The decision of the starting codeword is known when it is in the store or taken in the start
cycle. Otherwise it is owed: the first row is issued before it and waits for it in the
correction stage, no later row is issued and no next release starts before it; in the cycle of
its handshake the first row is corrected into the output FIFO and the second row is issued. A
discarded codeword (``ctx.discard``) leaves as one beat with ``sof`` and ``eof``, no valid
lane and no RAM read; its decision is still consumed (the beat waits for it when it is owed)
and its errata rows are still written. The status record is written into the record FIFO at a
start whose decision is known, else when the owed decision is taken: ``cw_idx``,
``n_errors``, ``n_erasures``, ``uncorrectable`` and ``reason`` from the decision, or
``uncorrectable`` with ``UNC_DISCARDED`` for a discarded codeword.

Correction. The row issued in cycle ``t`` has its codeword and errata words in ``t+1``; the
corrected row is codeword XOR errata when the decision is ok, the codeword alone otherwise, with
the symbols of lanes that are not valid set to zero, and is written into the output FIFO at the
end of ``t+1``, or, for a first row waiting for its decision, at the end of the handshake cycle. A row is issued only while the correction register and the output FIFO together
hold fewer than 3 rows, which gives one row a cycle with ``out.ready`` high and never overflows
the FIFO.

Pipeline, latency, throughput
-----------------------------

=====================================================  ========================================
quantity                                               value
=====================================================  ========================================
fill                                                   one beat a cycle; RAM write in the cycle
                                                       of the handshake
errata row written (cycle ``w``) to readable           ``w+1``
decision handshake ``d`` to the first row valid on     ``d+1`` (the first row waited in the
``out``, idle buffer, errata row 0 written before      correction stage); ``d+3`` when errata
``d``                                                  row 0 is written in ``d``
decision stored before errata row 0 is written (``w``) first row valid on ``out`` in ``w+3``
release rate                                           one row a cycle while the errata rows
                                                       are in; the next codeword's first row is
                                                       issued in the cycle after the previous
                                                       one's last row
RS(255,239), Chien search with the decision scan       decision 33, first corrected row on
(specification budget)                                 ``out`` 34 (budget 36)
RS(255,239), Chien search with the decision after      last errata row 41, decision 42, first
the last row                                           corrected row on ``out`` 43
first corrected row on ``out`` to the W handshake      4 cycles (the data mover's merge, packer
of the codeword's first byte                           and write channel, RS(255,239) at
                                                       ``P = 16``, aligned destination)
=====================================================  ========================================

Sustained rate, RS(255,239) at ``P = 16`` (16 beats a codeword, one every 16 cycles): an
isolated codeword's first row is issued about 24 cycles after its last fill beat (errata row 0
readable), before its decision in both orders, and waits for it in the correction stage; under
load the release of the next codeword starts in the cycle after the previous one's last row,
its decision either stored or owed, so the rows leave without a bubble between codewords in
both orders (measured, see Verification). A release that reaches an errata row not yet written
(rows slower than one a cycle) holds at that row until it is readable. The
fifth codeword is filled into the released slot behind the read row, so the fill never waits;
the errata store alternates its two areas. The boot configuration (two slots, RS(255,247) at
``P = 4``, 64 beats a codeword) waits in the fill for the release of the codeword two ahead;
it has no throughput target.

Hazards and ordering
--------------------

* Neither RAM is read and written at one address in one cycle: writes into the slot or area
  being released stay behind its read row, and a release starting in the cycle of its last
  errata row write needs that row to be after row 0.
* No errata row is read in the cycle it is written, nor before: a row is readable from the cycle
  after its write, and the release of a codeword that passed the writer (negative lead) reads
  no errata row.
* The first row's RAM words are held in the RAM output registers while it waits for the
  decision: no read is issued meanwhile.
* Decisions, records and output codewords keep the arrival order. A decision is paired with its
  codeword by count: the store entry of decision ``j`` is the slot of codeword ``j``, and a
  decision taken with no decision owed and none stored for the starting codeword is that
  codeword's own. A release does not start while a decision is owed, so the record FIFO never
  has more than one record in flight per release.
* Deadlock: a release needs only older codewords' progress and room at the outputs; the errata
  and decision of the oldest buffered codeword never depend on a later codeword's fill, and the
  decision store takes decisions up to ``N_SLOTS`` codewords ahead of the release, so the fill,
  errata and decision paths cannot wait on one another in a cycle.

State
-----

Control (reset): fill slot and row, slot occupancy, registered readies, errata area, row and
lead, decision store flags and write slot, release slot, area, row and active flag, decision
owed, correction valid, FIFO pointers and counts. Datapath (enabled, not reset): slot table,
decision store entries, released codeword's row count, positions, context and decision,
correction register, FIFO storage, both RAMs. No word is read before it is written.

Parameters
----------

``P`` (1..32), ``N_SLOTS`` (at least 2) and ``N_PROFILES`` (1..8) are checked at elaboration;
``ceil(1023/P)`` rows must fit the beat width.

RAMs and resources
------------------

=========================  =====================================  ============  ============
RAM (``ers_ram_1r1w``)     size                                   enterprise    boot
=========================  =====================================  ============  ============
codeword buffer            ``N_SLOTS*ceil(1023/P)`` x ``10*P``    256 x 160     512 x 40
errata store               ``2*ceil(1023/P)`` x ``10*P``          128 x 160     512 x 40
=========================  =====================================  ============  ============

In synthesis both RAMs are register-file macros (Architecture, RAMs and macros): enterprise
2 banks x 3 tiles and 1 x 3 tiles of 128 x 64, boot 4 banks of one 128 x 64 each.

Flops: output FIFO 3 rows (``10*P + P + 2`` bits and the context), record FIFO 2 entries, slot
table ``N_SLOTS`` contexts and row counts, decision store ``N_SLOTS`` entries of 16 bits. No multiplier: the correction is an XOR per lane.

Verification
------------

The buffer has no unit bench; it is tested at the top level (decode jobs, back-to-back
codewords, discarded codewords, reset under traffic). The bound checker asserts the protocol of
the five interfaces; the registered readies against their rules (slot occupancy, errata area
lead, decision store: decision ``j`` is taken only once codeword ``j - N_SLOTS`` has started
its release); that no fill write enters a slot before its codeword's release, that fill writes
into the slot being released and errata writes of a later codeword into the area being
released stay behind the read row; that every read of either RAM returns a word written in an
earlier cycle for the codeword being released (a write generation per word); no read and write
of one address in one cycle; the errata lead against the codeword counts and its range;
decisions and errata rows in fill order; each record against its codeword and decision;
output codewords in order, after their decision, and one empty beat exactly for a discarded
codeword; an owed decision releasing its waiting first row in its handshake cycle; output FIFO
room and output framing.

Run: top_boot_decode and top_boot_errors (quick builds), top_enterprise_decode and
top_enterprise_perf (coverage builds): every test passes but the known failure
``top_boot_errors.AbortSolverTest`` (Known issues). The Chien search still offers each
decision after the codeword's last errata row, so these runs exercise that order only;
``DecPerfTest`` measured 14.66 input bytes per cycle, read busy 91.6 %, latency 48 cycles for
the isolated codeword and 48 to 51 over the 64 (unchanged by this buffer). Decisions before
and between the rows, decisions ahead of the previous codeword's rows and of the fill, errata
rows slower than the release, and random output and record backpressure were run in a
unit-level harness of the buffer with this checker bound (not part of the suite), in both
configurations, with no failure; with the decision scan's timing (errata row 0 before the
decision) it measured 1 cycle from the decision handshake to the first row on ``out`` for an
idle buffer and rows at one a cycle with no gap between back-to-back RS(255,239) codewords
(16 beats every 16 cycles), in both orders.
