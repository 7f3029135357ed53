Codeword buffer and corrector (ers_cbuf)
========================================

Function
--------

The buffer holds each decode codeword from its arrival until its decision, then releases it in
arrival order, corrected with the errata values of the Chien search when the decision is ok and
unmodified otherwise, with one status record per codeword. It is the delay RAM and correction
block of "Design and Implementation of 100 Gbps Reed-Solomon Decoders" (section 3.2.4, the
Delay_RAM and its output-address generator; section 4.1.2.2, the Correction_Block), with
``N_SLOTS`` codeword slots in one 1R1W RAM and an errata store. As in the thesis's
output-address generator, the read row of Chien position ``i`` is the reversal
``(n+z-1-i)/P``, which is the arrival row, so the rows leave in ascending order and no second
reversal is needed for the ascending AXI writes.

Files: ``rtl/cbuf/ers_cbuf.sv`` (RAMs, record FIFO, wiring), ``ers_cbuf_fill.sv`` (fill side:
slot ring, write address, slot table), ``ers_cbuf_ewr.sv`` (errata store write side),
``ers_cbuf_rel.sv`` (release sequencer, lane valid flags, records), ``ers_cbuf_out.sv``
(correction stage and output FIFO). Checkers: ``dv/sva/ers_cbuf_chk.sv``, bound by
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
dec         ers_dec_if.dst     decision of the codeword whose release started last
prof        ers_prof_if.user   ``cfg.n``, ``cfg.punct`` and ``pad`` of the released codeword
out         ers_sym_if.src     corrected codewords in arrival order; ``lane_vld`` 0 on pad and
                               punctured lanes (symbols 0 there), ``era`` 0
rec         ers_rec_if.src     one ``status_rec_t`` per codeword, in release order
==========  =================  ================================================================

``in.ready``, ``errata.ready`` and ``dec.ready`` are registers; ``out`` and ``rec`` come from
FIFOs. Because the decode stream reaches the buffer through an eager fork, the fill may run a
beat ahead of or behind the syndrome computer; the buffer depends only on the order of
codewords, never on that alignment. Errata rows and decisions are paired with buffered
codewords by order (the Chien search keeps the arrival order); the row index and context on
those interfaces are compared with the buffer's own order by the bound checker only.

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
release, ``errata.ready`` registered the same way. Two areas suffice for full rate: one
codeword is released while the next one's rows arrive.

Release. A release starts when no release is active, the previous codeword's decision has been
taken, the oldest unreleased codeword is filled and has all its errata rows (its last row may be
written in the start cycle, unless it is row 0), and the output and record FIFOs have room. The
release reads rows ``0..B-1`` of the slot and of the errata area, one a cycle. Each row carries
its lane valid flags: lane ``l`` with position ``i = n+z-1-b*P-l`` is valid when ``p <= i < n``
(the front pad and the punctured parity are dropped). The first row is issued before the
decision is known; the decision is taken from the next cycle on (``dec.ready`` is high from the
cycle after the start until the take) and the first row waits for it in the correction stage,
so no later row is issued before it. A discarded codeword (``ctx.discard``) leaves as one beat
with ``sof`` and ``eof``, no valid lane and no RAM read; its errata rows and decision are still
consumed. The status record is written into the record FIFO when the decision is taken:
``cw_idx``, ``n_errors``, ``n_erasures``, ``uncorrectable`` and ``reason`` from the decision, or
``uncorrectable`` with ``UNC_DISCARDED`` for a discarded codeword.

Correction. The row issued in cycle ``t`` has its codeword and errata words in ``t+1``; the
corrected row is codeword XOR errata when the decision is ok, the codeword alone otherwise, with
the symbols of lanes that are not valid set to zero, and is written into the output FIFO at the
end of ``t+1``. A row is issued only while the correction register and the output FIFO together
hold fewer than 3 rows, which gives one row a cycle with ``out.ready`` high and never overflows
the FIFO.

Pipeline, latency, throughput
-----------------------------

=====================================================  ========================================
quantity                                               value
=====================================================  ========================================
fill                                                   one beat a cycle; RAM write in the cycle
                                                       of the handshake
last errata row taken (``e``) to release start         0 cycles (the same cycle)
decision taken                                         ``e+1`` at the earliest
first corrected row valid on ``out``                   ``e+2`` (the cycle after the decision is
                                                       taken)
release rate                                           one row a cycle; the next codeword's
                                                       first row is issued in the cycle after
                                                       the previous one's last row
RS(255,239) in the architecture's budget (cycles)      last errata row 41, decision 42, first
                                                       corrected row 43 (budget 44)
first corrected row on ``out`` to the W handshake      4 cycles (the data mover's merge, packer
of the codeword's first byte                           and write channel, RS(255,239) at
                                                       ``P = 16``, aligned destination): 47,
                                                       the budget's output figure
=====================================================  ========================================

Sustained rate, RS(255,239) at ``P = 16`` (16 beats a codeword, one every 16 cycles): a
codeword's release starts about 38 cycles after its last fill beat, so when it starts the next
three codewords hold the other three slots (the third of them being filled). The fifth codeword
is filled into the released slot behind the read row, eleven rows behind it, so the fill never
waits; the errata store alternates its two areas. The boot configuration (two slots, RS(255,247)
at ``P = 4``, 64 beats a codeword) waits in the fill for the release of the codeword two ahead;
it has no throughput target.

Hazards and ordering
--------------------

* Neither RAM is read and written at one address in one cycle: writes into the slot or area
  being released stay behind its read row, and a release starting in the cycle of its last
  errata row write needs that row to be after row 0.
* The first row's RAM words are held in the RAM output registers while it waits for the
  decision: no read is issued meanwhile.
* Decisions, records and output codewords keep the arrival order; the release of a codeword does
  not start before the previous codeword's decision has been taken, so the record FIFO never has
  more than one record in flight per release.
* Deadlock: a release needs only older codewords' progress and room at the outputs; the errata
  and decision of the oldest buffered codeword never depend on a later codeword's fill, so the
  fill, errata and decision paths cannot wait on one another in a cycle.

State
-----

Control (reset): fill slot and row, slot occupancy, registered readies, errata area, row and
occupancy, release slot, area, row and active flag, decision owed, correction valid, FIFO
pointers and counts. Datapath (enabled, not reset): slot table, released codeword's row count,
positions and context, correction register, FIFO storage, both RAMs. No word is read before it
is written.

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
table ``N_SLOTS`` contexts and row counts. No multiplier: the correction is an XOR per lane.

Verification
------------

The buffer has no unit bench; it is tested at the top level (decode jobs, back-to-back
codewords, discarded codewords, reset under traffic). The bound checker asserts the protocol of
the five interfaces, the registered readies against the occupancy rule, that no write enters a
slot or area before its codeword's release and that writes into the slot or area being released
stay behind the read row, no read of a row written in the same cycle, that a release starts
only with its data and errata, that the decision taken belongs to the codeword released, output
FIFO room, output framing, and one empty beat for a discarded codeword.
