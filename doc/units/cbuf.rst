Codeword buffer and corrector (ers_cbuf)
========================================

Function
--------

The buffer holds each decode codeword from its arrival until its release, and releases the
codewords in arrival order, corrected with the errata values of the Chien search when the
decision is ok and unmodified otherwise, with one status record per codeword. Decisions and
errata rows come independently: each in codeword order, a codeword's decision before, between or
after its errata rows (Architecture, Decode pipeline and latency budget, Decision scan). A
codeword's first row leaves once its decision and that row's errata values are in, each later
row once its values are in. Codewords of a failed job (Architecture, Decode pipeline and latency
budget, Codewords of a failed job) are discarded at their decision or released without output at
their release start. It is the delay RAM and correction block of "Design and Implementation of
100 Gbps Reed-Solomon Decoders" (section 3.2.4, the Delay_RAM and its output-address generator;
section 4.1.2.2, the Correction_Block), with ``N_SLOTS`` codeword slots in one 1R1W RAM and an
errata store. As in the thesis's output-address generator, the read row of Chien position ``i``
is the reversal ``(n+z-1-i)/P``, which is the arrival row, so the rows leave in ascending order
and no second reversal is needed for the ascending AXI writes.

Files: ``rtl/cbuf/ers_cbuf.sv`` (RAMs, record FIFO, wiring), ``ers_cbuf_fill.sv`` (fill side:
slot ring, write address, slot table), ``ers_cbuf_ewr.sv`` (errata store write side, row
availability), ``ers_cbuf_rel.sv`` (decision store, release sequencer, lane valid flags,
records), ``ers_cbuf_out.sv`` (correction stage, output FIFO and parity reports). Checkers:
``dv/sva/ers_cbuf_chk.sv``, bound by ``dv/sva/ers_cbuf_bind.sv``.

Interfaces
----------

==========  ==================  ===============================================================
port        interface           use
==========  ==================  ===============================================================
in          ers_sym_if.dst      decode stream (branch of the eager fork shared with the syndrome
                                computer and the erasure unit): ``sym`` and ``eof``; ``ctx`` of
                                the ``eof`` beat
errata      ers_errata_if.dst   errata rows of the Chien search, in codeword and row order
dec         ers_dec_if.dst      decisions, in codeword order, at any time relative to the rows
prof        ers_prof_if.user    ``cfg.n``, ``cfg.punct`` and ``pad`` of the released codeword
jobstat     ers_jobstat_if.mon  ``failed`` per job slot, at the decision handshake and at the
                                release start
out         ers_sym_if.src      corrected codewords in arrival order; ``lane_vld`` 0 on pad and
                                punctured lanes (symbols 0 there), ``era`` 0
rec         ers_rec_if.src      one ``status_rec_t`` per codeword, in release order
par_inj     par_inj_t           parity injection broadcast of the monitor (to both RAMs)
perr        ers_perr_if.src     entry 0: failed codeword buffer rows, entry 1: failed errata
                                rows, each when used for release (RAM parity)
==========  ==================  ===============================================================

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
"next decision's entry is free". At the handshake a codeword is discarded at its decision when
``dec.ctx.discard`` is set or ``jobstat.failed[dec.ctx.slot]`` is high in that cycle; the
store keeps that flag with the decision.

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
its handshake the first row is corrected into the output FIFO and the second row is issued.

A codeword is released without output, as one beat with ``sof`` and ``eof``, no valid lane,
``ctx.discard`` set and no RAM read, when it was discarded at its decision (``ctx.discard`` of
its fill, or a decision discarded at the handshake, stored or taken in the start cycle) or when
``jobstat.failed`` of its job slot is high in its start cycle. Its decision is still consumed
(the beat waits for it when it is owed) and its errata rows are still written. When an owed
decision discards the codeword whose first row waits, that row becomes the one empty beat
(``eof``, no valid lane, ``ctx.discard``) and the release ends there: no later row is issued,
and the slot and errata area are free. A job slot that fails after the start leaves the
codeword's release as it is (the write engine clears the strobes of a failed job).

The status record is written into the record FIFO at a start whose decision is known, else
when the owed decision is taken: ``cw_idx``, ``n_errors``, ``n_erasures``, ``uncorrectable``
and ``reason`` from the decision, or, for a codeword discarded at its decision,
``uncorrectable`` with ``UNC_DISCARDED``, zero counts and ``ctx.discard`` set. A codeword
released without output only because its job slot had failed at its start keeps the record of
its decision (and its context); the record gatherer drops the records of failed job slots.

Correction. The row issued in cycle ``t`` has its codeword and errata words in ``t+1``; the
corrected row is codeword XOR errata when the decision is ok, the codeword alone otherwise, with
the symbols of lanes that are not valid set to zero, and is written into the output FIFO at the
end of ``t+1``, or, for a first row waiting for its decision, at the end of the handshake cycle.
A row is issued only while the correction register and the output FIFO together hold fewer than
3 rows, which gives one row a cycle with ``out.ready`` high and never overflows the FIFO.

Pipeline, latency, throughput
-----------------------------

=====================================================  ========================================
quantity                                               value
=====================================================  ========================================
fill                                                   one beat a cycle; RAM write in the cycle
                                                       of the handshake
errata row written (cycle ``w``) to readable           ``w+1``
decision handshake ``d`` to the first row on ``out``,  ``d+1`` (the first row waited for it
idle buffer, errata row 0 written before ``d``         in the correction stage)
the same, errata row 0 written in cycle ``w``, w >= d  ``w+3``
release rate                                           one row a cycle while the errata rows
                                                       are in; the next codeword's first row is
                                                       issued in the cycle after the previous
                                                       one's last row
RS(255,239), Chien search with the decision scan       decision 33, first corrected row on
(specification budget; unit-level measurement with     ``out`` 34 (budget 36)
errata row 0 before the decision)
RS(255,239), Chien search with the decision after      last errata row 41, decision 42, first
the last row                                           corrected row on ``out`` 43
first corrected row on ``out`` to the W handshake      4 cycles (the data mover's merge, packer
of the codeword's first byte                           and write channel, RS(255,239) at
                                                       ``P = 16``, aligned destination)
=====================================================  ========================================

Sustained rate, RS(255,239) at ``P = 16`` (16 beats a codeword, one every 16 cycles): an
isolated codeword's first row is issued about 24 cycles after its last fill beat (errata row 0
readable), before its decision in both orders, and waits for it in the correction stage; under
load the release of the next codeword starts in the cycle after the previous one's last row, its
decision either stored or owed, so the rows leave without a bubble between codewords in both
orders (measured, see Verification). A release that reaches an errata row not yet written (rows
slower than one a cycle) holds at that row until it is readable. The fifth codeword is filled
into the released slot behind the read row, so the fill never waits; the errata store alternates
its two areas. The boot configuration (two slots, RS(255,247) at ``P = 4``, 64 beats a codeword)
waits in the fill for the release of the codeword two ahead; it has no throughput target.

Hazards and ordering
--------------------

* Neither RAM is read and written at one address in one cycle: writes into the slot or area
  being released stay behind its read row, and a release starting in the cycle of its last
  errata row write needs that row to be after row 0.
* No errata row is read in the cycle it is written, nor before: a row is readable from the cycle
  after its write, and the release of a codeword that passed the writer (negative lead) reads
  no errata row. The release passes at most ``N_SLOTS`` codewords ahead of the writer, so the
  lead stays in its range however far the decisions run ahead of the rows.
* The failed flags are read in two places only: the decision handshake (discarded at the
  decision: record and output) and the release start (output only). A flag that rises between
  them removes the output and keeps the record; one that rises after the start changes nothing
  in the buffer.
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

RAM parity
----------

Both RAMs store byte parity (Architecture, RAM parity: codeword buffer RAM 4, errata store RAM
5; ``ers_ram_1r1w`` with ``PARITY`` on). A row of ``10*P`` bits carries ``ceil(10*P/8)`` parity
bits: enterprise 20 (stored word 180 bits), boot 5 (45 bits). The wrappers' ``rd_perr`` byte
flags come with the read words into the correction stage, where each RAM's flags are ORed into
one "word failed" bit. The buffer itself changes nothing: the release is neither stalled nor
reordered, and a failed row leaves with its data as read.

Which reads are used. A row's words are read at its issue and consumed when the row is written
into the output FIFO (once, also for a first row that waited in the correction stage for its
decision: the RAM outputs hold its words, no second read). Only those are reported:

* codeword word: used when the row goes out with output. A codeword released without output
  (discarded at its decision, or its job slot failed at its release start) reads no row, and
  a first row that turns into the empty beat because its owed decision discards the codeword
  was read but is not used;
* errata word: used when the errata values are applied, i.e. the decision is ok (known at the
  issue, or taken while the first row waits). The errata row read with a first row whose owed
  decision then says not ok or discarded is a speculative read and is not used; a row of a
  codeword known not ok reads no errata row;
* the word counts as a whole: a failed byte in pad or punctured lanes, whose symbols are set to
  zero on output, still reports, as the specification's table counts the row read for release.

Report. ``perr`` entry 0 (codeword buffer) and entry 1 (errata store) pulse, registered, in the
cycle after the row's output FIFO write: a row issued in cycle ``t`` reports in ``t+2``, a first
row released by its owed decision in cycle ``d`` reports in ``d+1``. ``addr`` is the RAM word
address (slot times ``ceil(1023/P)`` plus the row; errata area times ``ceil(1023/P)`` plus the
row), ``job`` = 1 and ``slot`` the codeword's job slot from its context. Both words of one row
may fail: one pulse on each entry in the same cycle. The queue manager fails the job (status
``PARITY``), and the downstream units treat it as any failed job: the write engine clears the
strobes of its later bursts, the record gatherer drops its later records, and the buffer
releases its later codewords without output (failed slot at the release start).

Limit: the codeword's own status record is written into the record FIFO at its release start
(or at its owed decision), before its later rows are read, so a failure in row ``b > 0`` is
reported after that record has left; the gatherer drops it only when the job's failure reaches
it first. The job's completion says ``PARITY`` in every case, and the data of a failed job are
undefined (Architecture, RAM parity).

Cost and timing. Per RAM an OR of 20 (boot 5) byte flags behind the wrappers' 9-input XOR trees,
two flip-flops of reports, the read addresses and read flags kept with the row in the correction
register (2 x 16 + 2 bits) and the report's address and slot registers (2 x 16 + 3 bits). The
corrected data gain nothing: the flags go only into the report registers, whose input is
the RAM output, the XOR tree, the OR and an AND with the FIFO write, shorter than the data path
through the correction XOR and the lane mask. The release and its latency figures above are
unchanged (the reports are off the release path). ``make synth UNIT=ers_cbuf SYN_JOBS=1``
(enterprise, with the reports, before placement): worst setup slack 375.1 ps at the slow
corner on the same path as before the reports (profile pad to the lane valid flags of the
correction register; 425.9 ps in the run before them, Verification), no report register
among the endpoints of the 20 worst paths (up to 610.2 ps); worst hold slack 11.9 ps at the
slow corner and -45.1 ps at the fast corner, at the write address input of the errata store's
macro (a flip-flop straight into a macro, left to the layout's hold repair); 11,301 cells,
3,965.7 um^2.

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

With parity the stored words are 180 bits (enterprise) and 45 bits (boot): the macro tiling is
unchanged (3 tiles of 64 bits, one tile in boot).

In synthesis both RAMs are register-file macros (Architecture, RAMs and macros): enterprise
2 banks x 3 tiles and 1 x 3 tiles of 128 x 64, boot 4 banks of one 128 x 64 each.

Flops: output FIFO 3 rows (``10*P + P + 2`` bits and the context), record FIFO 2 entries, slot
table ``N_SLOTS`` contexts and row counts, decision store ``N_SLOTS`` entries of 17 bits. No
multiplier: the correction is an XOR per lane.

Verification
------------

The buffer has no unit bench; it is tested at the top level (decode jobs, back-to-back
codewords, discarded codewords, job errors and aborts, halts, reset under traffic). The bound
checker asserts the protocol of the five interfaces; the registered readies against their rules
(slot occupancy, errata area lead, decision store: decision ``j`` is taken only once codeword
``j - N_SLOTS`` has started its release); that no fill write enters a slot before its
codeword's release, that fill writes into the slot being released and errata writes of a later
codeword into the area being released stay behind the read row; that every read of either RAM
returns a word written in an earlier cycle for the codeword being released (a write generation
per word); no read and write of one address in one cycle; the errata lead against the codeword
counts and its range; decisions and errata rows in fill order; each record against its
codeword and decision (``UNC_DISCARDED``, zero counts and ``ctx.discard`` exactly for a codeword
discarded at its fill or decision, the failed flag sampled at the handshake); output codewords
in order and after their decision; one empty beat exactly for a codeword discarded at its fill
or decision or whose job slot had failed at its release start; an owed decision releasing its
waiting first row in its handshake cycle; output FIFO room and output framing.

Run: top_boot_decode and top_boot_errors (quick builds, then coverage builds), top_boot_dbg
(quick build), top_enterprise_decode and top_enterprise_perf (coverage builds): every test
passes but the known failure ``top_boot_errors.AbortSolverTest`` (Known issues). The Chien
search still offers each decision after the codeword's last errata row, so these runs exercise
that order only; ``DecPerfTest`` measured 14.66 input bytes per cycle, read busy 91.6 %, latency
48 cycles for the isolated codeword and 48 to 51 over the 64 (the same figures as before the
decision store). The boot error tests reach the turn of a waiting first row into the empty beat
by a decision taken after its job failed (line coverage). Decisions before and between the rows,
decisions ahead of the previous codeword's rows and of the fill, errata rows slower than the
release, random failed flags and random output and record backpressure were run in a unit-level
harness of the buffer with this checker bound (not part of the suite), in both configurations,
with no failure; with the decision scan's timing (errata row 0 before the decision) it measured
1 cycle from the decision handshake to the first row on ``out`` for an idle buffer, 3 cycles
when errata row 0 comes in the decision cycle, and rows at one a cycle with no gap between
back-to-back RS(255,239) codewords (16 beats every 16 cycles), in both orders. ``make synth
UNIT=ers_cbuf`` (enterprise, before placement): worst setup slack 425.9 ps at the slow corner
(profile pad to the lane valid flags); from ``dec.valid`` and ``jobstat.failed`` the worst paths
end at ``in.ready`` with 511.7 ps and 501.1 ps of slack (input delay of the SDC included).

Parity (RAM parity above). The checker asserts that a row written into the output FIFO with
output read its codeword word, and its errata word when corrected, and that perr entries 0 and
1 report exactly the failed words of such rows (errata words of corrected rows only), in the
next cycle, with the row's word address, ``job`` = 1 and the codeword's job slot. Run: a
directed harness of the buffer (enterprise, ``P = 16``, this checker bound; not part of the
suite) injected one codeword-buffer write before the third codeword (row 0 of slot 2: one
report on entry 0, word 128, slot 2), one errata write before the fifth codeword's rows (one
report on entry 1, word 0, slot 0), one before the sixth, whose decision is not ok (no
report: the errata are not applied), and one before the eighth, discarded at its decision (no
report: no row read); every checker property held. ``top_boot_traffic`` and
``top_enterprise_traffic`` with ``--test "Dec|Discard|Abort|Halt"`` (3 tests each) pass with
the reports in place (no injection: the
injection register is not in this build). The top-level parity tests
(injection through ``PAR_INJ``, the job's ``PARITY`` completion) were not run here.
