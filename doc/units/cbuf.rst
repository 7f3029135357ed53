Codeword buffer and corrector (ers_cbuf)
========================================

Function
--------

The buffer holds each decode codeword from its arrival until its release, and releases the
codewords in arrival (slot) order, corrected with the errata values of the Chien search or of
the rebuild unit when the decision is ok and unmodified otherwise, with one status record per
codeword. Errata rows and decisions come from the two sources through a merge in front of the
buffer (``ers_cbuf_arb``, below), slot-addressed: each row and decision carries the codeword's
buffer slot (``ctx.buf_slot``) and is stored in that slot's area and entry (Architecture,
Rebuild path, Codeword buffer). Each source keeps its own codeword order; the two interleave in
any order, and a codeword's decision comes before, between or after its rows (Architecture,
Decode pipeline and latency budget, Decision scan). The rows of a codeword may be sparse (the
rebuild unit sends only the rows that hold an erased position): a row not sent reads as zero.
A codeword's first row leaves once its decision and that row's errata values are in (or its
errata are complete), each later row likewise. Codewords of a failed job (Architecture, Decode
pipeline and latency budget, Codewords of a failed job) are discarded at their decision or
released without output at their release start. It is the delay RAM and correction block of
"Design and Implementation of 100 Gbps Reed-Solomon Decoders" (section 3.2.4, the Delay_RAM and
its output-address generator; section 4.1.2.2, the Correction_Block), with ``N_SLOTS`` codeword
slots in one 1R1W RAM and an errata store. As in the thesis's output-address generator, the read
row of Chien position ``i`` is the reversal ``(n+z-1-i)/P``, which is the arrival row, so the
rows leave in ascending order and no second reversal is needed for the ascending AXI writes.

Files: ``rtl/cbuf/ers_cbuf.sv`` (RAMs, record FIFO, wiring), ``ers_cbuf_fill.sv`` (fill side:
slot ring, write address, slot table), ``ers_cbuf_ewr.sv`` (errata store write side: row masks,
complete flags, row availability), ``ers_cbuf_rel.sv`` (decision store, release sequencer, lane
valid flags, records), ``ers_cbuf_out.sv`` (correction stage, output FIFO and parity reports);
``ers_cbuf_arb.sv`` and ``ers_cbuf_arb_ch.sv`` (the two-source merge in front of the buffer).
Checkers: ``dv/sva/ers_cbuf_chk.sv``, bound by ``dv/sva/ers_cbuf_bind.sv``.

Interfaces
----------

==========  ==================  ===============================================================
port        interface           use
==========  ==================  ===============================================================
in          ers_sym_if.dst      decode stream (branch of the eager fork shared with the syndrome
                                computer and the erasure unit): ``sym`` and ``eof``; ``ctx`` of
                                the ``eof`` beat
errata      ers_errata_if.dst   errata rows of both sources (merged), slot-addressed, each
                                source's rows ascending per codeword, ``last`` on the final one
dec         ers_dec_if.dst      decisions of both sources (merged), slot-addressed, one per
                                codeword, at any time relative to the rows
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
beat ahead of or behind the syndrome computer (the syndrome branch may take a codeword's last
beat before the fill). Errata rows and decisions are paired with buffered codewords by slot:
``ctx.buf_slot`` (the decode codeword count modulo ``N_SLOTS``, set by the packer) addresses the
area and the decision entry. The fill keeps its own slot counter, which is the authority for
the release order; the bound checker asserts that ``in.ctx.buf_slot`` equals it at every first
beat when ``ERS_CHK_BUF_SLOT`` is defined, and that every row and decision carries the slot of
its codeword. Within a slot the buffer tells the codeword in release from the next occupant by
the codeword identity (``ctx.slot``, ``ctx.cw_idx``): the next occupant may send rows and its
decision before the previous one's release is done (below). ``errata.ready`` is low only in the
one cycle of an early row's write (below); ``dec.ready`` is never low out of reset (every
decision finds its entry free, below).

Structure
---------

Fill. Codewords take the slots in ring order; beat ``b`` is written to row ``b`` of the slot in
the cycle of its handshake (arrival order). The slot table keeps each codeword's context and
last row index from its ``eof`` beat (``discard`` and ``last_cw`` may rise within a codeword).
A slot is refilled behind its own release: the fill enters a slot only once its previous
occupant's release has started, and while that release runs the fill writes row ``w`` only
after the release has read rows ``w`` and ``w+1`` (read row ``> w+1``); the row of margin orders
the errata (below). ``in.ready`` is computed from the next fill position, the next slot
occupancy and the release's next-state values and registered.

Errata store. One area of ``ceil(1023/P)`` rows per slot: row ``r`` of a codeword's errata is
written to row ``r`` of the area of ``ctx.buf_slot`` in the cycle of its handshake. Per area a
written-row mask (``ceil(1023/P)`` bits) and a complete flag (set by ``last``), each in two banks:
the bank of the area's owner (the oldest codeword of the slot whose release is not done) and
the bank of the next occupant. Row ``r`` of the codeword being released is readable when its
mask bit was set in an earlier cycle, or when its errata are complete; a row not sent then
reads as zero (it is not read from the RAM, and the correction XORs zero). When the owner's
release is done its bank is cleared and the next occupant's bank becomes the owner's. The next
occupant of a slot is filled only after the release of the slot's previous occupant has
started, so an area serves at most these two codewords at a time.

Which codeword a row belongs to: its identity (``ctx.slot``, ``ctx.cw_idx``) is compared with
the owner's (the release's codeword once it starts, else the slot table entry of a filled
codeword; a row for an owner not yet filled is the owner's, as nothing else can send then):

* the owner's row: written, into the owner's bank;
* a row of the next occupant while the owner's release runs: written, into the next bank. It
  lands in a row the owner has already read: the next occupant's rows follow its syndromes,
  which follow the fork's hand-over of its last beat, which needs the fill to have taken the
  beat before it, so the release has read every row up to the new codeword's last (the row of
  margin in the fill rule);
* the one exception is a one-beat codeword whose only beat the syndrome branch took while the
  owner had not started (the fill was waiting for the slot): its row 0 is held in the early
  register and written in the cycle after the owner's start, with ``errata.ready`` low for that
  one cycle. There is one such row at a time (the next needs the fill to have taken this
  codeword's beat, which follows the owner's start);
* a row of a codeword whose release is done (its errata were not needed: discarded, known not
  ok, or an owed decision that discarded it) is dropped. If that codeword's last row had not
  come at its release done, the slot keeps its identity (late) and drops its rows up to the
  last one; the slot's next release waits for that.

Decision store. One entry per slot in two banks (decision, reason, counts, ``rbd``,
``unchecked``, discard flag): the bank of the slot's oldest unstarted codeword and the next
one's (a one-beat codeword can be decided, through the syndrome branch, before its slot's
previous occupant starts). A decision is the owed one when its slot and identity are those of
the started codeword waiting for it; one taken at a release start with the starting codeword's
slot and identity, none being stored, is used at once; any other is stored, in the next bank
when the slot holds a filled, unstarted codeword of another identity, else in the slot's bank.
The start consumes its slot's entry and passes the slot's bank on. No decision ever finds its
entry occupied: a slot's next decision is its unstarted codeword's (the previous one's entry
was freed at that codeword's start) or the following occupant's (other bank), and a third
codeword of the slot cannot be filled before the first one's release is done. ``dec.ready`` is
therefore a register that is high out of reset, and the checker asserts the entry is free at
every store. At the handshake a codeword is discarded at its decision when
``dec.ctx.discard`` is set or ``jobstat.failed[dec.ctx.slot]`` is high in that cycle; the
store keeps that flag with the decision.

Release. A release starts when no release is active and no decision is owed (below), the
oldest unreleased codeword is filled, its slot has no late codeword, its errata row 0 is
readable (or its errata are complete), and the output and record FIFOs have room; row 0 is not
needed for a discarded codeword or one whose stored decision is not ok. The release reads rows
``0..B-1`` of the slot and of the errata area, one a cycle; row ``b > 0`` is issued once its
errata row is readable or its errata are complete (not needed once the decision is known not
ok). Each row carries its lane valid flags: lane ``l`` with position ``i = n+z-1-b*P-l`` is
valid when ``p <= i < n`` (the front pad and the punctured parity are dropped).

The decision of the starting codeword is known when it is in the store or taken in the start
cycle (with its slot and identity). Otherwise it is owed: the first row is issued before it and
waits for it in the correction stage, no later row is issued and no next release starts before
it; in the cycle of its handshake the first row is corrected into the output FIFO and the second
row is issued.

A codeword is released without output, as one beat with ``sof`` and ``eof``, no valid lane,
``ctx.discard`` set and no RAM read, when it was discarded at its decision (``ctx.discard`` of
its fill, or a decision discarded at the handshake, stored or taken in the start cycle) or when
``jobstat.failed`` of its job slot is high in its start cycle. Its decision is still consumed (the
beat waits for it when it is owed); its errata rows still to come are dropped. When an owed decision
discards the codeword whose first row waits, that row becomes the one empty beat (``eof``, no valid
lane, ``ctx.discard``) and the release ends there: no later row is issued, and the slot and errata
area are free (rows still to come are dropped). A job slot that fails after the start leaves the
codeword's release as it is (the write engine clears the strobes of a failed job).

The status record is written into the record FIFO at a start whose decision is known, else
when the owed decision is taken: ``cw_idx``, ``n_errors``, ``n_erasures``, ``uncorrectable``
and ``reason`` from the decision, and the rebuild flags ``rebuilt`` = ``dec.rbd``,
``fallback`` = ``ctx.rebuild`` and not ``dec.rbd`` (a rebuild codeword decided by the Chien
search), ``unchecked`` = ``dec.unchecked``; or, for a codeword discarded at its decision,
``uncorrectable`` with ``UNC_DISCARDED``, zero counts, the three flags zero and ``ctx.discard``
set. A codeword
released without output only because its job slot had failed at its start keeps the record of
its decision (and its context); the record gatherer drops the records of failed job slots.

Correction. The row issued in cycle ``t`` has its codeword and errata words in ``t+1``; the
corrected row is codeword XOR errata when the decision is ok (zero errata for a row its source
did not send), the codeword alone otherwise, with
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
errata row written (cycle ``w``) to readable           ``w+1`` (its mask bit is a register);
                                                       ``w+2`` with the errata write stage
                                                       (more than four slots)
decision handshake ``d`` to the first row on ``out``,  ``d+1`` (the first row waited for it
idle buffer, errata row 0 written before ``d``         in the correction stage)
the same, errata row 0 written in cycle ``w``, w >= d  ``w+3`` (``w+4`` with the write stage)
merge in front of the buffer (``ers_cbuf_arb``)        one cycle, source handshake to the
                                                       buffer's input; one row and one decision
                                                       a cycle through
release rate                                           one row a cycle while the errata rows
                                                       are in; the next codeword's first row is
                                                       issued in the cycle after the previous
                                                       one's last row
RS(255,239), Chien search with the decision scan       decision 34, first corrected row on
(specification budget; unit-level measurement with     ``out`` 35 (budget 37)
errata row 0 before the decision)
RS(255,239), Chien search with the decision after      last errata row 42, decision 43, first
the last row                                           corrected row on ``out`` 44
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
into the released slot behind the read row (two rows behind, which it is by far), so the fill
never waits; each codeword's errata go to its own slot's area. The boot configuration (two
slots, RS(255,247) at ``P = 4``, 64 beats a codeword) waits in the fill for the release of the
codeword two ahead, one row longer than before the row of margin; it has no throughput target.
These figures are the buffer's, from its own ``errata`` and ``dec`` ports (measured again with
the slot addressing, Verification). The merge in front of it adds one register stage to both
paths, so the top-level latency from the last input beat to the first corrected write gains at
most one cycle once the merge is in the top level (``DecPerfTest`` without the merge: 38 cycles
for the isolated codeword, 37 to 39 over the 64; target 48).

Slots in the wide configuration
-------------------------------

At ``P = 32`` an RS(255,239) or RS(255,223) codeword is ``B = 8`` beats, and the specification's
wide targets bring one every 8 cycles (four solvers for a 32-cycle run at ``t = 16``). A slot
is held from its codeword's first fill beat until that codeword's release has begun (the next
occupant's fill may then enter it, behind the read row). Estimate of that residence for
RS(255,223) with 16 errors, in cycles from the codeword's last data R handshake, from the
specification's decode pipeline table ("Decode pipeline and latency budget") with the solver's
latency (``n-k`` = 32 cycles from the bank's input handshake to its result at ``e = 0``, one
more with a hazard; solver chapter) and the Chien search's (errata row ``b`` valid ``b+4``
cycles after its input handshake, the decision ``ceil(B/2)+2``; Chien search chapter):

=========================================================  ========
event                                                      cycle
=========================================================  ========
first fill beat (the last beat reaches the fill in 4, the  -3
seven before it one a cycle)
solver loaded (7, and the rebuild unit's register stage)   8
solver result                                              40 (41)
errata row 0 and decision at the buffer (the merge's       45, 47
register stage included)
release start: errata row 0 readable (the errata write     47
stage below), the decision taken in the start cycle
=========================================================  ========

The residence is about 50 cycles (51 with a solver hazard). At one codeword every 8 cycles at
most ``ceil(50/8) = 7`` codewords hold a slot at a time (6.3 on average), so ``N_SLOTS = 8`` is
enough: the codeword eight behind, whose first beat comes 64 cycles after this one's, finds
its slot's release started about 14 cycles earlier, almost two codewords of margin for a late
decision or a stalled output. RS(255,239) (16 solver iterations) holds a slot about 34
cycles (5 slots). The releases themselves run at one row a cycle, 8 rows for 8 cycles, with no
slack: the write port takes a codeword's 8 data beats and a quarter beat of status record, so
over a long job the write side paces the release and the fill waits once every slot is held.
Errata write stage. With more than four slots (``ERR_WR_STAGE``, the wide configuration) the
errata RAM is written one cycle after the row's handshake, from a register (address, row and
enable): in the unit's synthesis at ``P = 32`` the write enable, which waits for the row's
classification (the slot's owner, its release start and done, through the slot-indexed mask
select), reached the wrapper's parity generation (the injection's flip follows the write
enable) and the macro's data inputs 87.7 ps late. The row's mask bit is still set at the
handshake, so a row is known (for ``row_final``, the complete flag and the classification of
later rows) as before; only the read of the word in its RAM write cycle is held: the release's
row availability is cleared for that one cycle when the word it would read is being written.
A row that the release waits for therefore leaves one cycle later (errata row written in
``w``: readable in ``w+2``); at the Chien search's timing the decision comes two cycles after
errata row 0, so the first row of a decode codeword is not delayed (table above). Enterprise
and boot (four slots and two) write in the handshake cycle as before.

``make synth CONFIG=wide UNIT=ers_cbuf SYN_JOBS=1`` (before placement, the synthesis summary).
Without the write stage: worst setup slack -87.7 ps at the slow corner, from the release slot
through the mask select, the release start and done, the row's classification and the write
enable into the parity generation of the errata store's wrapper and the macro data inputs
(every one of the 20 worst endpoints on that path); 24,068 cells, 9,844.5 um^2. With the
stage: +75.8 ps, from the release slot to the next-state masks (the classification's clear and
set); 24,941 cells, 10,021.2 um^2 (codeword buffer and errata store 3,760.5 um^2 each with
their 12 macros, the errata write side 1,004.2); worst hold slack +5.7 ps at the slow corner and
-48.1 ps at the fast corner, at a data input of an errata store macro (a flip-flop straight into
a macro, left to the layout's hold repair, as in enterprise).

The slot index fits the context's ``ctx.buf_slot`` field (``BUF_SLOT_W`` = 3 bits, up to 8
slots); more slots would need a wider field, which ``ers_pkg`` owns. Every ``N_SLOTS``-sized
structure scales with the parameter: the slot table, the held flags and identities, the
decision store (``2*N_SLOTS`` entries), the errata masks (``2*N_SLOTS*ceil(1023/P)`` bits: 512
at ``P = 32`` as at ``P = 16``), the late identities, and in the monitor the release gate's
counts per slot and the capture rings (``N_SLOTS + 2`` entries). The bound checker's codeword
ring has 32 entries and looks 16 codewords back, more than the ``N_SLOTS + 1`` codewords that
can be filled ahead of their records.

Hazards and ordering
--------------------

* Neither RAM is read and written at one address in one cycle: fill writes into the slot
  being released stay two rows behind its read row; errata writes of the next occupant land in
  rows the release has read (the early row waits for the start); the owner's own row being read
  was written in an earlier cycle, and a release starting in the cycle of an errata row write
  reads that row only if it was written before.
* No errata row is read in the cycle it is written, nor before: a row is readable from the cycle
  after its write (registered mask), or once the errata are complete, when a row not sent is not
  read at all.
* Slot ordering: a codeword's errata and decision follow its syndromes, so its fill, which the
  syndrome branch leads by at most one beat, is behind its slot's previous release: the slot's
  area and entry hold at most the codeword in release (or waiting) and the next occupant, told
  apart by identity. Rows of a codeword whose release is done are dropped (late identity), so
  they never reach the next occupant's mask; the slot's next release waits for them to end.
* The failed flags are read in two places only: the decision handshake (discarded at the
  decision: record and output) and the release start (output only). A flag that rises between
  them removes the output and keeps the record; one that rises after the start changes nothing
  in the buffer.
* The first row's RAM words are held in the RAM output registers while it waits for the
  decision: no read is issued meanwhile.
* Records and output codewords keep the fill (slot) order; decisions and rows of the two
  sources come in any interleaving. A release does not start while a decision is owed, so the
  record FIFO never has more than one record in flight per release.
* Deadlock: a release needs only older codewords' progress and room at the outputs; the errata
  and decision of the oldest buffered codeword never depend on a later codeword's fill;
  ``errata.ready`` is low for one cycle only after the start that frees an early row, and
  ``dec.ready`` never, so neither source waits on the other through the merge's shared output
  register for more than a cycle or two; a late codeword's rows come from its source in that
  source's order, independently of the buffer.

State
-----

Control (reset): fill slot and row, slot occupancy and held flags, registered readies, errata
row masks, complete flags, banks, late flags and early row flag, decision store flags and
banks, release slot, row and active flag, decision owed and its slot, correction valid, FIFO
pointers and counts; in the merge the hold and output valid flags and the last-served input.
Datapath (enabled, not reset): slot table, late identities, early row, decision store entries,
released codeword's row count, positions, context and decision, correction register, FIFO
storage, the merge's hold and output registers, both RAMs. No word is read before it is written.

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
address (in both RAMs the slot times ``ceil(1023/P)`` plus the row), ``job`` = 1 and ``slot`` the
codeword's job slot from its context. A row its source did not send reads no errata word and
reports nothing. Both words of one row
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
3,965.7 um^2. These synthesis figures are those of the buffer before slot addressing (two
errata areas); the slot-addressed buffer was not synthesized (Verification).

Parameters
----------

``P`` (1..32), ``N_SLOTS`` (at least 2, its slot index within ``ctx.buf_slot``: at most 8) and
``N_PROFILES`` (1..8) are checked at elaboration; ``ceil(1023/P)`` rows must fit the beat width.

RAMs and resources
------------------

Both RAMs are ``N_SLOTS*ceil(1023/P)`` words of ``10*P`` bits:

=========================  ============  ============  ============
RAM (``ers_ram_1r1w``)     enterprise    boot          wide
=========================  ============  ============  ============
codeword buffer            256 x 160     512 x 40      256 x 320
errata store               256 x 160     512 x 40      256 x 320
=========================  ============  ============  ============

With parity the stored words are 180 bits (enterprise), 45 bits (boot) and 360 bits (wide):
the macro tiling is unchanged in enterprise and boot (3 tiles of 64 bits, one tile in boot);
in wide it is 6 tiles (5 without parity) in 2 banks, 12 register-file macros per RAM.

The errata store has one area per slot (slot addressing, Architecture, Rebuild path): in the
enterprise configuration that is 4 areas instead of the 2 of the release 1.0 buffer, twice the
errata store (128 x 160 before); in boot (2 slots) its size is unchanged.

In synthesis both RAMs are register-file macros (Architecture, RAMs and macros): enterprise
2 banks x 3 tiles of 128 x 64 each (errata store: 3 tiles before), boot 4 banks of one
128 x 64 each, wide 2 banks x 6 tiles.

Flops: output FIFO 3 rows (``10*P + P + 2`` bits and the context), record FIFO 2 entries, slot
table ``N_SLOTS`` contexts and row counts, decision store ``2*N_SLOTS`` entries of 19 bits,
errata row masks ``2*N_SLOTS*ceil(1023/P)`` bits (enterprise 512, boot 1,024, wide 512) and
complete flags, late identities ``N_SLOTS`` x 18 bits, early row ``10*P + N_SLOTS`` bits and a few
flags; the merge: per stream two hold registers and one output register (errata
``10*P + 9 + 1 + 30`` bits, decisions 46 bits). No multiplier: the correction is an XOR per
lane.

Errata and decision merge
-------------------------

``ers_cbuf_arb`` takes the errata rows and the decisions of the Chien search (source 0) and of
the rebuild unit (source 1) and gives the buffer one errata and one decision stream; the buffer
needs no order between the sources, as both are slot-addressed, and the merge keeps each
source's own order. Each stream (``ers_cbuf_arb_ch``) has a one-entry hold register per input and
an output register: an input's ready is a register (its hold register empty), the output valid
and payload are registers, so no combinational path runs from the buffer to a source. A
transfer taken from an input goes straight into the output register when that is free and the
input wins, else into its hold register. Arbitration is round robin per transfer (a row or a
decision): with both inputs offering, the one not served last wins, so under contention they
alternate one for one; an input alone passes at one transfer a cycle. Fairness: with the output
draining, a waiting input is served within two cycles (measured one and two cycles, standalone,
below); it never starves. Latency one cycle from the input handshake to the buffer's input.

The top level does not instantiate the merge yet: ``ers_top`` feeds the buffer from the Chien
search directly, and sets ``ctx.buf_slot`` on the decode stream from a count of its own until the
packer sets the field. The merge's register stage adds one cycle to the path of the last
decision into the buffer (see the pipeline table).

Verification
------------

The buffer has no unit bench; it is tested at the top level (decode jobs, back-to-back
codewords, discarded codewords, job errors and aborts, halts, reset under traffic). The bound
checker asserts the protocol of the five interfaces; the registered readies against their rules
(slot occupancy with the fill's row of margin, ``errata.ready`` low only in an early row's write
cycle, ``dec.ready`` high out of reset); that every errata row and decision belongs to a codeword
filled or being filled into the slot it names (identity and ``ctx.buf_slot``), one decision per
codeword, rows ascending and none after ``last``; with ``ERS_CHK_BUF_SLOT`` defined, that
``in.ctx.buf_slot`` equals the fill's slot at each first beat (to be defined once the packer sets
the field); that no decision is stored into an occupied entry, and an early row is row 0, one at a
time; that no fill write enters a slot before its codeword's release and fill writes into the
slot being released stay two rows behind the read row; that an errata row of a later codeword
written into the slot being released lies behind the read row; that every read of either RAM
returns a word written in an earlier cycle for the codeword being released (a write generation
per word); that a row needing errata is issued only once its row was sent or the codeword's
errata are complete, and the errata word is read exactly when the row was sent and is needed;
no read and write of one address in one cycle; each record against its codeword and decision in
fill order (``UNC_DISCARDED``, zero counts, no rebuild flag and ``ctx.discard`` exactly for a
codeword discarded at its fill or decision, the failed flag sampled at the handshake;
``rebuilt``, ``fallback``, ``unchecked`` from the decision and the fill's ``ctx.rebuild``); output
codewords in order and after their decision; one empty beat exactly for a codeword discarded at
its fill or decision or whose job slot had failed at its release start; an owed decision
releasing its waiting first row in its handshake cycle; output FIFO room and output framing.
``dv/sva/ers_cbuf_arb_chk.sv`` (bound into each channel of the merge) asserts the registered
readies, the output held while stalled, one grant at most and only to a candidate, no free output
slot left empty, no input losing two free output slots in a row, and no transfer lost or
duplicated.

Run with the slot-addressed buffer (quick builds, ``ctx.buf_slot`` from the top level's count, the
merge not in the top level): top_boot_decode 9 passed, top_boot_traffic 26 passed (the 15 RAM
parity tests among them: ParCbufTest, ParErrataTest, ParTwoRamsTest, ParLastCodewordTest,
ParAbortTest and the others), top_boot_errors 26 passed and the known failure
``AbortSolverTest`` (Known issues), top_enterprise_decode 9 passed, top_enterprise_traffic 26
passed (the same 15 parity tests), top_enterprise_perf 11 passed (``DecPerfTest``: 15.44 input
bytes per cycle, read busy 96.5 %, latency 38 cycles isolated and 37 to 39 over the 64). These
runs have the Chien search as the only source (every row of every codeword, in order). A unit-level
harness of the buffer behind the merge (not part of the suite; SystemVerilog, with this checker
and the merge's bound), in both configurations (``P = 16``, 4 slots, 2,000 codewords; ``P = 4``,
2 slots, 1,000 codewords): four profiles (one row, three rows, 16 rows, nine rows with
punctured parity) mixed at random, an eager fork in front of the fill (the syndrome branch a
beat ahead at random), source 0 sending every row and source 1 random sparse rows (at least one),
each source's rows and decisions at independent random delays after the codeword's syndromes
(decisions before, between and after the rows, and ahead of earlier codewords of the other
source), 8 % of codewords discarded at the fill, random output and record backpressure; the
output compared with codeword XOR errata (zero for rows not sent, none when not ok), the records
with the decisions. It passed, with every path reached: early rows (17 and 11), next-occupant
rows (247, 197), dropped rows of released codewords (768, 692) and late codewords (107, 101),
owed decisions (317, 150), decisions stored in the next bank (14, 9), rows not sent read as zero;
three more seeds each gave no failure either. Directed in the same harness (64 RS-like codewords
of 16 rows, source 0 only): decision handshake to the first row valid on ``out`` 1 cycle when the
decision is last, errata row 0 write to it 3 cycles when the rows follow the decision, and no gap
between codewords at ``P = 16`` (1,077 and 1,064 cycles, as the release 1.0 buffer in the same
harness); at ``P = 4`` with two slots the fill waits for the slot as before, 1,728 cycles against
1,697 for the release 1.0 buffer (the fill's row of margin).
Two planted faults (next-occupant rows written without the early register; no late codeword
kept) were each caught by this checker. The merge alone (random traffic on both inputs and on
the output's ready, 8,000 cycles): each input's order kept, 1,998 transfers in 2,000 cycles
with both inputs always offering, a waiting input served within two cycles with the output
draining; an input always preferred was caught by its fairness assertion. Not run with the slot
addressing: top_*_dbg, top_*_regs, the enterprise error bench, coverage builds, ``make synth``;
the figures below are of the buffer before slot addressing.

Wide configuration (quick build, every checker bound): ``top_wide_main`` ``DecSingleTest``,
``DecJobsTest``, ``DecPairedSolversTest``, ``DecErasuresTest``, ``DecPunctureTest``,
``DecShortCodewordsTest`` (one-beat codewords: the early row and lane flags at 32 lanes) and
``DecSolverBankTest`` passed; ``top_wide_perf`` ``DecPerfTest``: RS(255,239) at 31.57 input
bytes per cycle, read busy 98.7 %, latency 37 cycles isolated and 36 to 46 over the 64 (targets
28, 85 % and 48); ``DecPerf223Test``: RS(255,223) with 16 errors each at 28.04 input bytes per
cycle (target 28), read busy 87.6 %, latency 53 to 54 cycles. The RS(255,223) run takes a
codeword every 9.1 cycles, not 8; which stage sets that pace (the slots' residence, the solver
bank's interval with its hazard cycle at ``2v = n-k``, or the write port's quarter beat of
record per codeword) was not measured. An estimate from these figures: a slot is held about as
long as the latency (the first fill beat comes 4 cycles before the last R handshake, the release
starts about 4 cycles before the first W), some 53 cycles, so about 6 codewords hold a slot at
one every 9.1 cycles and the eighth slot is not reached.

Eight slots and the errata write stage at ``P = 16``. Before the wide top level could be
built (its elaboration stopped at the queue manager's data width check), the buffer with eight
slots and the
write stage was run in the enterprise top level with ``N_SLOTS = 8`` (an enterprise parameter
set changed in that one figure, a private build, not shipped), every checker bound:
``DecSingleTest``, ``DecJobsTest``, ``DecPairedSolversTest``, ``DecErasuresTest``,
``DecPunctureTest``, ``DecShortCodewordsTest``, ``RbdPositionsTest``, ``RbdMixTest``,
``DbgHaltTest`` and ``ParErrataTest`` passed; ``DecPerfTest`` measured 15.06 input bytes per
cycle, read busy 94.1 %, latency 40 cycles isolated and 39 to 41 over the 64 (target 48);
``RbdPerfTest`` (16 erased positions) 15.54 input bytes per cycle and latency 37 isolated, 35
to 38 over the 64, one cycle more for the isolated codeword than the four-slot enterprise
buffer's 36 (the rebuild unit's rows follow its decision, so the write stage's cycle shows;
its target of 32 is missed either way, Known issues).

Release 1.0 buffer (two errata areas, errata and decisions paired by order): top_boot_decode and
top_boot_errors (quick builds, then coverage builds), top_boot_dbg (quick build),
top_enterprise_decode and top_enterprise_perf (coverage builds): every test passes but the known
failure ``top_boot_errors.AbortSolverTest`` (Known issues). The Chien search still offers each
decision after the codeword's last errata row, so these runs exercise that order only;
``DecPerfTest`` measured 14.66 input bytes per cycle, read busy 91.6 %, latency 48 cycles for the
isolated codeword and 48 to 51 over the 64 (the same figures as before the decision store). The
boot error tests reach the turn of a waiting first row into the empty beat by a decision taken
after its job failed (line coverage). Decisions before and between the rows, decisions ahead of
the previous codeword's rows and of the fill, errata rows slower than the release, random failed
flags and random output and record backpressure were run in a unit-level harness of the buffer
with this checker bound (not part of the suite), in both configurations, with no failure; with the
decision scan's timing (errata row 0 before the decision) it measured 1 cycle from the decision
handshake to the first row on ``out`` for an idle buffer, 3 cycles when errata row 0 comes in the
decision cycle, and rows at one a cycle with no gap between back-to-back RS(255,239) codewords (16
beats every 16 cycles), in both orders. ``make synth UNIT=ers_cbuf`` (enterprise, before
placement): worst setup slack 425.9 ps at the slow corner (profile pad to the lane valid flags);
from ``dec.valid`` and ``jobstat.failed`` the worst paths end at ``in.ready`` with 511.7 ps and
501.1 ps of slack (input delay of the SDC included).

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
