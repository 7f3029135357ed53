Debug and performance monitor (ers_dbg)
=======================================

Function
--------

``ers_dbg`` observes the engine and answers the monitor range (``0x3000-0x3FFF``) and the debug
window (``0x8000-0xFFFF``) of the register map. It holds:

* performance counters with an atomic snapshot-and-clear, a histogram of corrected symbols per
  codeword, stall counters per unit boundary, queue occupancy and AXI beat counters;
* a trace buffer of ``TRACE_DEPTH`` timestamped per-job events with a stop-on-uncorrectable
  trigger;
* an error-injection stage between the symbol packer and the decoder fork;
* halt-on-failure: a gate on the codeword buffer's output that holds the release of a failing
  codeword, and a snapshot of its syndromes, errata syndromes, erasure locator, error
  locator, errata evaluator, erasure count and error locator degree;
* RAM parity (a next-release feature, architecture chapter, "RAM parity"): the parity
  injection register ``PAR_INJ`` and its broadcast to every RAM wrapper, the parity error
  counters ``PAR_ERR[r]``, and the check of the trace RAM's own words on window reads.

Nothing in the monitor back-pressures the datapath unless a halt is armed: the counters and the
trace observe handshakes and never drive a ready, trace events that cannot be written are dropped
and counted, and the injection stage, a register stage, takes one beat per cycle and holds the
packer only behind the decode fork's back-pressure. The register layout is in the "Register
map" chapter (section "Monitor range and debug window"); this chapter gives the behaviour.

Structure
---------

===============  ============================================================================
block            function
===============  ============================================================================
ers_dbg          register answer of both ranges, read multiplexers, sub-block wiring
ers_dbg_tap      event taps: every observed handshake registered into one-cycle pulses
ers_dbg_cnt      counter bank: live counters, snapshot registers, saturation
ers_dbg_trace    trace event sources, arbitration, timestamp, trace RAM and its control
ers_dbg_inj      error-injection stage on the decode stream (one register stage, full rate)
ers_dbg_halt     capture rings, halt snapshot, halt state and the release gate
ers_dbg_pconst   window read of the profile constants (two register stages)
===============  ============================================================================

Event taps
----------

The monitor is fed only through registers. ``ers_top`` gives it the valid, ready and payload
signals of the unit boundaries (read-only ``mon`` modports) and the queue manager's monitor
interface ``ers_qmmon_if``; ``ers_dbg_tap`` registers every event it needs (a handshake, a
stalled cycle, a decision with its fields) in the cycle after it happens, and everything behind
the taps (counters, trace sources, halt logic) works on those registered pulses. So no
combinational path runs from a unit across the chip into the counters, and an event is counted
one cycle after its handshake.

Observed boundaries on the rebuild path (architecture chapter, "Rebuild path"). The monitor's
``era`` port observes the solver bank's input (the rebuild unit's output, which passes the
erasure unit's output on and carries a ``skip`` token for each codeword the rebuild unit
decided), its ``kes`` port the solver bank's output (which passes the skip tokens on), and its
``errata`` and ``dec`` ports the merged errata and decision streams into the codeword buffer
(the Chien search's and the rebuild unit's, ``ers_cbuf_arb``): a decision is either source's,
``dec.rbd`` marks the rebuild unit's. The decisions of each source come in that source's
codeword order, and the two sources interleave. Without rebuild jobs the streams carry no skip
token and no ``rbd`` decision, and everything below is what it was before the rebuild path.

Discarded codewords. The monitor also observes the queue manager's per-slot failed flags
(``ers_jobstat_if``, ``mon`` modport). A decision (the ``ers_dec_if`` handshake into the
codeword buffer) is discarded when its context carries ``discard`` or when
``failed`` of its job slot is high in the handshake cycle; the tap registers that verdict with
the decision. A codeword decided before its job failed is a decision like any other and stays
counted and traced as such. Likewise an encoder codeword is discarded when its context carries
``discard`` or its slot has failed in the cycle of its last beat. A discarded decision counts
in ``CW_DISCARDED`` only, is traced as a ``CW_DECISION`` event with reason ``DISCARDED``, never
halts, never sets the trace trigger and never enters the halt snapshot; it still pops the capture
rings (a Chien search decision) and counts at the release gate, since its codeword passes every
stage and leaves the codeword buffer as one beat. The datapath of a failed job is not held for
any of this.

Counters
--------

Every counter has a live register and a snapshot register. A write of 1 to ``MON_CTRL.SNAP``
takes a snapshot: in one clock edge every snapshot register takes its counter's live value and
every live counter restarts from that cycle's increment, so an increment in the snapshot cycle
counts in the new period and no event is lost or counted twice. Software reads only snapshot
registers; they hold until the next snapshot. Counters saturate at their maximum (all ones) and
stay there until the next snapshot. A maximum (``*_MAX``) restarts from the value of its cycle.
``MON_SNAP_COUNT`` counts the snapshots taken since reset.

Widths (``ers_pkg``): ``DBG_CNT_W`` = 32 for event counts, ``DBG_SUM_W`` = 48 for the cycle
count and the occupancy sums, ``DBG_MAX_W`` = 16 for maxima.

Counter ``i`` is read at ``0x3400 + 8*i`` (bits 31:0) and ``0x3404 + 8*i`` (bits 47:32, zero for
the 32-bit and 16-bit counters), for ``i < 112``: the snapshot area is ``0x3400-0x37FF``.
Indices not listed (15, 28 to 31, 105 to 111), histogram bins above ``T_MAX+1`` and queues
``>= N_QUEUES`` read as zero.

=========  ==================  =====  =====================================================
index      name                width  counts (one per event unless said otherwise)
=========  ==================  =====  =====================================================
0          CYCLES              48     core cycles of the period
1          CW_DECODED          32     decisions not discarded (decode and combine-and-decode
                                      jobs)
2          CW_ENCODED          32     codewords leaving the encoder (last beat) not
                                      discarded: no ``discard`` and slot not failed at the
                                      last beat
3          CW_DISCARDED        32     discarded decisions (``discard``, or the job slot
                                      failed in the decision handshake cycle) plus
                                      discarded encoder codewords (``discard``, or the slot
                                      failed at the last beat)
4          SYM_CORRECTED       32     sum of ``n_err`` over correctable decisions not
                                      discarded
5          ERASURES            32     sum of ``n_era`` over correctable decisions not
                                      discarded
6          UNC_ERASURE_OVF     32     uncorrectable decisions not discarded, reason erasure
                                      overflow
7          UNC_DEGREE_FAIL     32     the same, reason degree failure
8          UNC_ROOT_COUNT      32     the same, reason root count
9          CW_INJECTED         32     codewords the injection stage changed (a lane's
                                      symbol or erasure flag)
10         RD_BEATS            32     AXI R handshakes (every stream, descriptors included)
11         WR_BEATS            32     AXI W handshakes
12         RD_ERR              32     R handshakes with RRESP SLVERR or DECERR
13         WR_ERR              32     B handshakes with BRESP SLVERR or DECERR
14         TRACE_DROPS         32     trace events dropped
16         STALL_PACK          32     cycles with a packer output (decode or encode stream)
                                      valid and not ready
17         STALL_SYN           32     syndrome output valid, not ready
18         STALL_ERA           32     solver bank input valid, not ready (the rebuild
                                      unit's output, which passes the erasure unit's
                                      output on; skip tokens included)
19         STALL_KES           32     solver bank output valid, not ready (skip tokens
                                      included)
20         STALL_CSEE          32     errata rows or decision into the codeword buffer
                                      valid, not ready: the merged streams of the Chien
                                      search and the rebuild unit (a decision offered
                                      ahead of its rows counts while the buffer does not
                                      take it)
21         STALL_CBUF          32     codeword buffer output valid and not taken (a halt
                                      hold counts)
22         STALL_WRITE         32     AXI WVALID high with WREADY low
23         STALL_ENC           32     encoder output valid, not ready
24         HALT_CYCLES         32     cycles with a halt in effect
25         CW_REBUILT          32     decisions not discarded with ``dec.rbd`` (decided by
                                      the rebuild unit; record flag ``rebuilt``)
26         CW_FALLBACK         32     decisions not discarded of rebuild codewords
                                      (``ctx.rebuild``) without ``dec.rbd``: fallen back
                                      to the Chien search (record flag ``fallback``),
                                      correctable or not
27         CW_UNCHECKED        32     decisions not discarded with ``dec.unchecked``
                                      (rebuilt with ``e = n-k``; record flag
                                      ``unchecked``)
32+b       HIST[b]             32     correctable decisions not discarded with
                                      ``n_err = b``, ``b = 0..T_MAX``
33+T_MAX   HIST_UNC            32     uncorrectable decisions (not discarded)
64+4q      SQ_OCC_SUM[q]       48     per cycle, adds the SQ entries pending of queue ``q``:
                                      ``(SQ_TAIL - SQ_HEAD) mod SQ_SIZE``
65+4q      SQ_OCC_MAX[q]       16     maximum of that value in the period
66+4q      CQ_OCC_SUM[q]       48     per cycle, adds the CQ entries not consumed:
                                      ``(CQ_TAIL - CQ_HEAD) mod CQ_SIZE``
67+4q      CQ_OCC_MAX[q]       16     maximum of that value in the period
96+r       PAR_ERR[r]          32     parity error reports of RAM ``r`` (``par_ram_e``,
                                      ``r < 9``): one per used word that failed its check
                                      (section "RAM parity")
=========  ==================  =====  =====================================================

A decision is the verdict on one codeword (the handshake into the codeword buffer) of the Chien
search or of the rebuild unit: ``ok``, ``reason``, ``n_err`` (roots that were not erasures) and
``n_era`` (erasures used), the values that the codeword's status record carries; for a
discarded decision the record, where one is written, carries reason ``UNC_DISCARDED``. A
rebuilt decision is correctable with ``n_err`` = 0 and ``n_era`` = e: it counts in
``CW_DECODED``, ``ERASURES`` and ``HIST[0]`` like any correctable decision, and in
``CW_REBUILT`` (and ``CW_UNCHECKED`` when unchecked); a fallback decision is a Chien search
decision like any other and counts in ``CW_FALLBACK`` as well. So ``CW_REBUILT +
CW_FALLBACK`` is the number of rebuild-job decisions not discarded, and ``CW_UNCHECKED <=
CW_REBUILT``. In every period
``CW_DECODED = sum(HIST) + HIST_UNC`` and ``HIST_UNC`` equals the sum of the three ``UNC_*``
counters; every decision counts in exactly one of ``CW_DECODED`` and ``CW_DISCARDED``, every
encoder codeword in exactly one of ``CW_ENCODED`` and ``CW_DISCARDED``. A ring of size below 2
adds zero occupancy.

Trace buffer
------------

Entries are 128 bits (four words) in a single-port RAM behind ``ers_ram_1p`` (``TRACE_DEPTH`` x
128: 1024 entries in the enterprise configuration; 16 entries, in flops, in boot). Entry ``i``
is read at ``0x8000 + 16*i + 4*w``, word ``w``.

==========  ======  ======================================================================
word        bits    field
==========  ======  ======================================================================
0           31:0    timestamp: the free-running core-cycle counter in the cycle after the
                    event's handshake (the tap cycle)
1           3:0     event type (below)
1           6:4     queue
1           9:8     job slot
1           15      PERR: set in the answer of a window read when the entry failed its
                    parity check (section "RAM parity"); written as 0
1           31:16   job tag (0 for DESC_ACCEPTED)
2, 3                event detail (below); unused bits are zero
==========  ======  ======================================================================

====  ===============  =======================================================================
type  event            detail
====  ===============  =======================================================================
1     DESC_ACCEPTED    a descriptor was accepted (the queue's SQ head advanced): word 2
                       bits 15:0 the SQ head after it; slot and tag zero
2     JOB_DISPATCHED   a job took a slot and its checks resolved: word 2 bits 15:0 codeword
                       count, bit 16 encode, bits 22:20 profile, bits 31:24 check status (the
                       completion status code, 0 when the checks passed)
3     FIRST_READ       the first data read command of the job (copy 0 stream) was issued
                       to the read engine (its command handshake; its first AR follows, later
                       when the read engine still serves earlier jobs)
4     CW_DECISION      the decision of every codeword of a decode or combine-and-decode job:
                       word 2 bits 15:0 codeword index, 23:16 ``n_err``, 31:24 ``n_era``;
                       word 3 bit 0 uncorrectable, bits 3:1 reason, bits 6:4 the record's
                       flags: bit 4 rebuilt (``dec.rbd``), bit 5 fallback (``ctx.rebuild``
                       without ``dec.rbd``), bit 6 unchecked (``dec.unchecked``). A
                       discarded decision (``discard``, or the job slot failed in the
                       handshake cycle) has word 3 bit 0 = 1, reason ``UNC_DISCARDED`` (4),
                       bits 6:4 zero and ``n_err`` = ``n_era`` = 0
5     COMPLETION       the job's completion entry was handed to the write engine: word 2 bits
                       7:0 completion status, 31:16 codewords processed; word 3 symbols
                       corrected
6     AXI_ERROR        a read or write command of the job completed with SLVERR or DECERR
                       received on the AXI port (a command that the job's failure ends early
                       inside the read engine, with no error response of its own, gives no
                       entry): word 2 bits 1:0 response, 6:4 read stream or write channel,
                       bit 8 write
7     ABORT            an abort of the queue started (slot and tag zero)
====  ===============  =======================================================================

Sources and drops. Each event type has one holding register. An event whose type is disabled
in ``TRC_CTRL.EVENT_MASK``, or that comes while tracing is disabled or stopped, is ignored. An
enabled event is taken into its holding register with its timestamp; if the register is still
full the event is dropped: ``TRC_DROPS`` and the ``TRACE_DROPS`` counter count it and
``ERR_CAUSE.TRACE_DROP`` is set. Two events of one type in one cycle (two queues' SQ heads, or
a read and a write error) keep the lower queue, or the read error, and drop the other. Each
cycle the full holding register of the lowest type number is written to the RAM. So entries
may reach the RAM up to seven cycles after their event, and entries of different types may be
out of timestamp order: the event order is the order of (timestamp, type). The trace never
stalls anything.

Control. ``TRC_CTRL.ENABLE`` starts recording at the write pointer. ``STOP_FULL`` = 0 wraps: the
pointer runs modulo ``TRACE_DEPTH`` and ``WRAPPED`` is set at the first wrap (the oldest entry is
then the one at the pointer). ``STOP_FULL`` = 1 stops when the last entry (``TRACE_DEPTH-1``) has
been written: the pointer wraps to 0, ``WRAPPED`` and ``STOPPED`` are set. Trigger: with
``TRIG_UNC`` set, the first ``CW_DECISION`` entry of an uncorrectable codeword written to the RAM
sets ``TRIGGERED`` (an entry with reason ``DISCARDED`` never does; a rebuilt decision is
correctable and never does, an uncorrectable fallback decision does like any other); after it
exactly ``TRC_POST`` more entries are written, then ``STOPPED`` is set. Stopped, the trace
records nothing until ``TRC_CLEAR``, which sets the pointer to 0, clears ``WRAPPED``,
``STOPPED``, ``TRIGGERED``, ``TRC_DROPS`` and the holding registers (the RAM keeps its
contents). ``TIMESTAMP`` reads the counter; it is 32 bits, counts every core cycle from reset
and wraps.

Readout. A window read of a trace entry uses the RAM port in a cycle with no trace write;
since writes are at most one per event, a read waits a few cycles at most. Reading while
tracing runs returns the entry as it is at that moment. The RAM's word and its parity flags
come out one cycle after the read; the flags are ORed and registered, and the entry is answered
in the cycle after that from the RAM's held read word, with ``PERR`` from the register.

Error injection
---------------

``ers_dbg_inj`` sits between the packer's decode output and the decode fork (syndrome computer,
erasure unit, codeword buffer and the Chien search's erasure-flag FIFO), so the injected symbols
are stored, corrected and counted like any other error.

Register stage. The stage is one register stage, a two-entry skid buffer (``ers_skid``) whose
output register drives the decode fork: one cycle of decode latency (a beat taken from the
packer is offered to the fork in the next cycle), one beat per cycle. The codeword-selection
compare, the lane select, the XOR and the erasure flags' AND and OR lie between the packer's
output register and the skid buffer's registers; the lane select is computed from registers only
(the packer's output beat, the stage's own selection state and beat count, and shadow copies of
the injection registers). So the stage's logic has a cycle of its own, and the fork's units (the
syndrome computer's input-scaling stage, the erasure unit's capture, the codeword buffer's fill,
the flag FIFO) start from registers, as at every unit boundary of the decode stream
(architecture chapter, "Interfaces"; the symbol interface's source drives from registers). The
stage's ready to the packer (``pk_dec.ready``) is a register, high while the skid entry is free,
so the packer never sees the fork's ready combinationally, and the fork's branches, released one
by one, all take the same beat from the stage's held output register. Cost: the two entries
(output register and skid entry), each ``P`` lanes of a 10-bit symbol, an erasure flag and a
lane-valid flag, with the first and last flags and the codeword context.

Shadow controls. The stage works from shadow copies of the injection registers, which take the
register values at the end of every cycle in which no beat waits at the stage's input (offered
and not taken: ``pk_dec.valid`` high, ``pk_dec.ready`` low). A beat is changed by the shadow
values of the cycle in which it is first offered, that is by the register values of the cycle
before it, and keeps them while it waits, whatever software writes meanwhile: a beat's injection
does not depend on how long the fork holds it back. The shadows take new values again at the end
of the cycle in which the waiting beat is taken. A one-shot selection clears the armed shadow at
once, in the edge in which ``INJ_CTRL.ARM`` clears.

A codeword is selected at its first beat when ``INJ_CTRL.ARM`` is set, the codeword is not
discarded, and, if ``BY_TAG``, its job's tag equals ``INJ_TAG``, and, if ``BY_INDEX``, its
codeword index equals ``INJ_INDEX``. In the beat number ``INJ_BEAT`` of a selected codeword
(beat 0 is the first, including the front-pad lanes), every lane ``l`` with ``INJ_LANES[l]``
set and holding a codeword position (lane valid) gets its symbol XORed with ``INJ_SYM``
(bits 9:8 ignored for GF(2^8) profiles) and, if ``INJ_CTRL.ERASE``, its erasure flag set. A
codeword in which the stage changed at least one lane counts in ``CW_INJECTED``: a lane of the
beat was selected and the mask has a bit in the profile's field, or ``ERASE`` is set (a mask of
zero, or of bits 9:8 only in GF(2^8), without ``ERASE`` changes nothing and is not counted). With
``INJ_CTRL.EVERY`` = 0 (one-shot) ``ARM`` clears at the first selected codeword's first beat;
with ``EVERY`` = 1 every selected codeword is injected until software clears ``ARM``. A
register write that lands at the end of cycle ``w`` reaches the shadow copies at the end of
cycle ``w+1`` (later, at the end of the cycle in which a beat waiting then is taken), so it
applies to the beats first offered in cycle ``w+2`` or later: the selection at a codeword's
first beat, the beat number, lanes, mask and erase flag at each beat.

Lane ``l`` of beat ``b`` holds codeword position ``n+z-1-b*P-l`` (``z = (-n) mod P`` front-pad
lanes), as in the symbol stream of the architecture chapter; position ``n-1`` is the first
transmitted symbol. A mask on a pad lane, a punctured lane or a beat past the codeword's last
injects nothing there.

Halt on failure
---------------

Capture. At every handshake of the syndrome output (syndromes), the solver bank's input
(errata syndromes, erasure locator, erasure count, overflow: the erasure unit's values, which
the rebuild unit passes on) and the solver bank's output (error locator ``sigma``, errata
evaluator, degree of ``sigma``, solver failure) the monitor writes the values with the codeword
context into a ring per stage of ``N_SLOTS + 2`` entries (6 in the enterprise configuration, 4
in boot). A skip token (``skip`` = 1: a codeword the rebuild unit decided, which never fails)
takes no entry in the solver-side rings. So the solver-side rings hold the Chien search's
codewords in the order in which it decides them, and at each Chien search decision their oldest
entries belong to the deciding codeword; the decision pops them, a discarded one too. A rebuilt
decision (``dec.rbd``) pops nothing. The syndrome ring holds every codeword in stream order; the
solver bank's input also carries every codeword once and in stream order (skip tokens
included), so the n-th transfer there belongs to the n-th syndrome entry, and its ring entry
keeps that position, from which the snapshot takes the syndromes. Only the solver's output is
captured (the errata evaluator comes from the solver bank, not from the Chien search's rows),
so the capture is the same whether the decision comes before, between or after the codeword's
errata rows.

Trigger. With ``HALT_CTRL.ARM`` set, the first Chien search decision that is not discarded
(section "Event taps": no ``discard`` and the job slot not failed in the handshake cycle) and is
uncorrectable (``HALT_CTRL.ANY`` = 0), or the first such decision whatever its verdict (``ANY``
= 1), halts. A rebuilt decision never halts, with ``ANY`` either: it is always correctable and
has no solver state to capture; a fallback decision is a Chien search decision and halts like
any other. The halt: the oldest ring entries and the decision are copied into the halt snapshot,
``ARM`` clears, ``HALT_STATUS.HALTED`` and the global ``STATUS.HALTED`` rise, and
``IRQ_STATUS.HALT`` is set (``irq_halt`` when enabled). ``HALT_STATUS.SNAP_MATCH`` is 1 when the
contexts of the three captured entries equal the decision's (it is the check that the rings were
in step).

Release gate. Between the codeword buffer's output and the data mover's output merge, the gate
counts, per buffer slot (``ctx.buf_slot``), the decisions the monitor has seen, discarded and
rebuilt ones included, and the codewords released (first beats that left; every codeword leaves
the buffer with a first beat, a discarded one as one empty beat). Codewords leave in slot order
and each slot holds one codeword at a time, but the two decision sources interleave, so a global
count would not tell whose decision has been seen; the counts of one slot alternate. While
``ARM`` is set or a halt is in effect, a codeword's first beat leaves only after its decision
(the one of its slot with the same number) has been seen, and the halting codeword's first beat
does not leave while the halt is in effect; every later codeword is behind it. A decision may be
seen long before its codeword's release (the Chien search offers it before, between or after the
errata rows); the codewords ahead of the halting one still leave, since the gate holds only the
first beat whose slot and number within the slot are the halting decision's. The codeword
buffer, then the decoder, the packer and the output merge (encode jobs too) stall by their
normal back-pressure; nothing is dropped. Status records of codewords already decided may still
be written. A write of 1 to ``HALT_RESUME`` ends the halt: the held codeword leaves with its
correction (or unmodified when uncorrectable) and everything continues in order, with no
codeword lost, duplicated or reordered. A queue abort written while halted leaves the halt in
effect: the aborted queue's codewords, the held one included, leave the gate after
``HALT_RESUME`` without any data byte written (the write engine drops the codewords of an
aborted job), and the queue's abort-done status follows after the resume, once they have left
the pipeline. Not armed and not halted, the gate passes valid and ready unchanged.

Snapshot readout (debug window). Syndromes ``S_j`` at ``0xC000 + 4j`` (``j < 2*T_MAX``), errata
syndromes ``T_j`` at ``0xC100 + 4j`` (``j < 2*T_MAX``), erasure locator ``Gamma_j`` at ``0xC200 +
4j`` (``j <= 2*T_MAX``), error locator ``sigma_j`` at ``0xC300 + 4j`` (``j <= 2*T_MAX``, zero for
``j > T_MAX``), errata evaluator ``Omega_j`` at ``0xC400 + 4j`` (``j < 2*T_MAX``); symbols in bits
9:0. The values are those on the unit interfaces: the syndromes ``S_j = r(alpha^(fcr+j))``, zero
for ``j >= n-k``; the erasure unit's errata syndromes (``T_j`` = coefficient ``e+j`` of
``Gamma(x)S(x)``, ``j < n-k``, the values the solver is seeded with; the solver's chapter) and
erasure locator ``Gamma`` (``Gamma_0 = 1``, no scale factor); the solver's error locator
``sigma``, the errors' part of the errata locator ``sigma(x)Gamma(x)`` (for a correctable
codeword proportional to the product over the error positions, erasures excluded, of ``1 - X
x``), and its errata evaluator ``Omega_j`` = coefficient ``n-k+j`` of ``sigma(x)Gamma(x)S(x)``,
zero for ``j >= n-k``. ``sigma`` and ``Omega`` carry one common nonzero scale factor (see the
locator interface in the architecture chapter, "Solver result and Forney's formula"). The
monitor registers ``HALT_CTX``, ``HALT_DEC`` and ``HALT_ERA`` give the context, the decision,
the error locator degree (the degree of ``sigma``: the number of errors of a correctable
codeword) and the erasure count. The snapshot holds until the next halt; ``SNAP_VALID`` says
one was taken; before the first halt the snapshot registers and window read as zero.

Profile constants
-----------------

The window reads the profile unit's constant table at ``0xE000 + 0x400 x p`` (register map,
"Debug window"): one word per constant of profile ``p``, the counts (``n-k``, pad, beats,
message beats, codeword, message and bitmap bytes), the syndrome input scales and step, the top
position, the Chien start offsets, the Forney factors and step and the generator coefficients.
The table is made of registers on the profile interface (profile unit chapter, "Constants"),
which the monitor reads through the interface's user modport: a window read takes no port of a
RAM and no cycle from any unit, so there is nothing to arbitrate and the datapath is never
delayed. ``ers_dbg_pconst`` selects the word in two register stages (the entry inside each
constant group of every profile, then the group and the profile) from the bus address, which
the register bus holds for the whole access. The values are those of a VALID profile; a read
while the profile is COMPUTING returns the table as it stands. Boot synthesis (``make synth
CONFIG=boot``, unplaced, slow corner): the read stages take 121 cells and their worst path has
+1358 ps of slack at 2.0 ns; the enterprise configuration (eight profiles of about 110 words)
has not been synthesized.

RAM parity
----------

A next-release feature (architecture chapter, "RAM parity": the reaction per RAM). The monitor
has three parts of it.

Injection (``PAR_INJ``, ``0x3070``). A register of ``RAM`` (3:0), ``ALL`` (8) and ``COUNT``
(23:16); reads return the last value written with ``ARM`` (31) as 0, reset 0, and byte strobes
apply as to every monitor register. A write with ``ARM`` = 1 (byte 3 strobed) drives the
broadcast ``par_inj`` (``ers_pkg::par_inj_t``) for one cycle, the cycle after the write: ``load``
= 1 and ``ram``, ``count`` and ``all`` as just written. The fields are the register itself and
``load`` one flip-flop, so the broadcast that ``ers_top`` fans out to every RAM wrapper starts
at registers. The wrapper of RAM ``ram`` loads ``count`` (0 cancels its pending injection) and
inverts the stored parity of its next ``count`` writes (byte 0's bit, or every byte's with
``ALL``), whichever unit writes it; a RAM number of 9 to 15 loads nothing. A write with ``ARM`` =
0 only sets the fields. The injection never stalls anything.

Counters. ``PAR_ERR[r]`` at index ``96 + r`` counts the reports of RAM ``r`` on the ``perr``
input (``ers_perr_if``, ``mon`` modport, nine entries in ``par_ram_e`` order, collected by
``ers_top``): each report (``valid`` pulse) is one used word that failed its check. The
``valid`` bits are registered on entry, as the taps do, so no path runs from a unit into the
counters; the counters are a third one-event ``ers_dbg_cnt`` bank of nine 32-bit counters, with
the snapshot-and-clear and saturation of every other counter. Their snapshots join the AND-OR
read select like the others, and the select's indices 105 to 111 have no counter and drop out.
The report's address and job are not used here (the register block captures the first one, the
queue manager fails the job).

Trace RAM (RAM 8). The trace RAM's words are used only by window reads: the trace writes entries
and never reads them itself. The wrapper checks the parity of every word it reads; a window read
of an entry that fails (any byte's flag) answers with word 1 bit 15 (``PERR``) set, whatever word
is read, and reports on ``perr_trace`` entry 0 (``addr`` = entry index, ``job`` = 0): one report
per window read, so reading the four words of a failing entry counts four in ``PAR_ERR[8]``; a
read that passes reports nothing. The report is a register (the flag), in the cycle of the
answer. The RAM has no initial contents, so a word never written would fail at random: only the
entries written since reset are checked. Entries are written from the pointer up and the pointer
restarts at 0 after ``TRC_CLEAR``, so the entries written since reset are always ``0 ..
n_written-1``; an 11-bit count of them (enterprise; 5 bits in boot), not cleared by
``TRC_CLEAR``, decides. A read of a never-written entry returns the RAM's contents as before,
with ``PERR`` clear. An injection into the trace RAM (``PAR_INJ.RAM`` = 8) inverts the parity of
the next ``COUNT`` entries written.

Cost. The flag's OR over the 16 parity bytes of an entry and its register sit behind the RAM's
read word, in the cycle after the read, so the read answer's path is no longer than before (it
now starts at the RAM's held word), at one more cycle of trace read latency. Flip-flops added:
``PAR_INJ`` 13 and the load bit, the nine counters with their snapshots (9 x 66: 32 live bits,
carry, saturation, 32 snapshot bits), the nine report registers, the written-entry count (11
bits in enterprise, 5 in boot), the read's check stage and the flag (2). The synthesis figures
below were measured on the monitor before the injection stage had its register stage. Boot
synthesis of the unit with parity (``make synth CONFIG=boot UNIT=ers_dbg``, the synthesis
summary): 42,515 cells, 6,449 um^2, against 40,580 cells and 6,156 um^2 in section "Area"
before parity; the difference includes the trace RAM's own parity bits and checks (16 x 16 bits
in boot, the wrapper's), which are not the monitor's logic. Static timing of the same run (slow
corner, 2.0 ns, unplaced, ideal clock): hold +46.4 ps at the slow corner and -3.8 ps at the
fast corner (a trace holding-register flag, unbuffered netlist). Enterprise, ``make synth
CONFIG=enterprise UNIT=ers_dbg SYN_JOBS=1`` before and with parity: 100,073 to 101,675 cells,
20,067 to 21,623 um^2 (+7.8%), most of it the trace RAM's twenty single-port macros instead of
sixteen (trace block 5,751 to 7,140 um^2); the counters ``cnt_par`` 66 cells; hold at the fast
corner -17.9 to -13.9 ps at the trace macros' data inputs, left to the layout's hold repair.

Run with the parity pieces: the boot and enterprise monitor benches (``top_boot_dbg``,
``top_enterprise_dbg``, every test passing, ``DbgRegsTest`` reading the 112 counter slots) and
the register benches (``top_boot_regs``; ``top_enterprise_regs``, see the register block's
chapter); the injection, the trace flag, the counters and the capture were checked through the
registers by a check that is not part of the test suite; the suite's parity tests were not part
of these runs.

Latency and throughput
----------------------

* Injection stage: one cycle on the decode path (one register stage), one beat per cycle.
* Counters and trace: an event is counted one cycle after its handshake (tap register); a trace
  entry is written two to eight cycles after its event.
* Release gate, armed: a codeword's first beat waits until two cycles after its decision.
* Register answers: monitor registers two cycles after ``req``; window reads of the snapshot two
  cycles, of a profile constant three; trace reads four cycles or more (one more than without
  the parity check: the flag's register).
* Parity: the injection broadcast one cycle after the ``PAR_INJ`` write; a parity report is
  counted one cycle after it arrives; the trace RAM's report in the cycle of the read's answer,
  two cycles after its RAM read.

Hazards
-------

* The snapshot pulse and the counter increments are registered in the same domain, so the
  snapshot is one edge for all counters; a 48-bit snapshot is read in two accesses, and both
  halves belong to the same snapshot.
* The capture rings rely on the stages being in order and on at most ``N_SLOTS + 1`` codewords
  between the syndrome output and the decision, plus one for the tap delay of the decision. A
  codeword whose syndromes are out has all its beats but at most the last one in the codeword
  buffer (the decode fork lets a branch run one beat ahead), so all but one such codeword hold
  a slot, and a slot is refilled only behind its release, which does not start before the
  decision is in (at the earliest one cycle before the buffer takes it). This holds wherever
  the decision falls among the errata rows; an earlier decision only shortens the span. The
  bound holds whichever source decides, since it rests on the buffer slots; the solver-side
  rings hold a subset of those codewords (no rebuilt one), and a syndrome entry is read
  through the position kept in its solver-side entry, so it too is read before the ring
  wraps onto it. ``SNAP_MATCH`` reports a violation.
* The release gate compares 8-bit wrapping counts of decisions and releases, per buffer slot.
  Decided codewords whose first beat has not left either hold a buffer slot (at most
  ``N_SLOTS``) or sit in the buffer's output stage (at most three rows, one codeword each when
  discarded), so the counts, summed over the slots or within one, are at most ``N_SLOTS + 3``
  apart, far within the wrap; a first beat never leaves before its decision is taken, so the
  release count does not run ahead. The decision's slot comes from its context and the
  release's from the first beat's context, both the packer's ``buf_slot``.

Area
----

Counter banks. The 32-bit counters of the table are built in two ``ers_dbg_cnt`` banks: the
one-event counters (one increment bit: the decision, error, beat, stall and halt counters and
the histogram bins) and the multi-event counters (``CW_DISCARDED``, ``SYM_CORRECTED``,
``ERASURES``, ``TRACE_DROPS``, increments of ``CNT_W`` bits); the unlisted indices 15 and 28 to
31 have no counter and read zero. The rebuild path's three counters (25 to 27) are in the
one-event bank. The cycle count and the occupancy sums keep their 48-bit
banks. The window read of a snapshot is an AND-OR select in ``ers_dbg`` of the counter whose
index is in address bits 11:3 (``0x80 + i``), over the counters that exist, so the indices
without a counter and the upper words of the 32-bit counters drop out; the register answer
registers the selected word in the request's first cycle, as before.

The synthesis figures of this section were measured on the monitor before the injection stage
had its register stage: the injection rows (``u_inj``, ``ers_dbg_inj``) are of the stage
without its skid buffer.

Boot configuration, ``make synth CONFIG=boot UNIT=ers_dbg`` (stock OpenROAD flow, ASAP7, the
target's summary of cells and area by instance, area in um^2 in brackets, before placement).
The flow keeps the modules past 5,000 cells; a smaller module is flattened, and then only its
flip-flops keep its instance name (tap, trace, cycle count, profile constants, injection, and
after the cut the register answer and the multi-event bank): its logic counts in "top".

=======================  ===============  ===============
instance                 cells before     cells after
=======================  ===============  ===============
top                      11,642 (1,136)   16,019 (1,573)
u_regs                   12,100 (1,141)   278 (101)
u_cnt32                  10,521 (1,743)   (removed)
u_cnt_one                (none)           6,561 (1,119)
u_cnt_multi              (none)           264 (96)
u_halt                   10,473 (1,543)   10,448 (1,543)
u_trace                  2,576 (939)      2,576 (939)
u_occ                    3,946 (602)      3,941 (606)
u_tap                    270 (98)         270 (98)
u_cycles                 98 (36)          98 (36)
u_pconst                 67 (24)          67 (24)
u_inj                    58 (21)          58 (21)
total                    51,751 (7,284)   40,580 (6,156)
=======================  ===============  ===============

Flip-flops: 8,873 before, 8,345 after.

Relative breakdown of every module (generic ``yosys``: ``read_slang -F rtl/cfg/boot.f --top
ers_dbg --keep-hierarchy``, ``synth``, ``stat``, every module kept, so no constant crosses a
module boundary; generic gates, not ASAP7 cells):

=============================  ==========  ==========
module                         before      after
=============================  ==========  ==========
ers_dbg (own logic)            417         2,967
ers_dbg_regs                   12,312      2,398
ers_dbg_cnt, 32-bit counters   6,917       4,126 + 749
ers_dbg_cnt, cycle count       246         246
ers_dbg_occ (with its bank)    1,442       1,442
ers_dbg_halt                   3,866       3,866
ers_dbg_trace                  2,044       2,044
ers_ram_1p, trace (16 x 128)   6,686       6,686
ers_dbg_pconst                 1,725       1,727
ers_dbg_tap                    537         535
ers_dbg_inj                    284         284
total                          37,716      28,317
=============================  ==========  ==========

Timing of the same runs (static timing of ``make synth``, slow corner, 2.0 ns, unplaced, ideal
clock, the unit's ports with their external delays): after the cut none of the 40 worst setup
endpoints is on the counter read. Hold at the fast corner -2.2 ps before and -2.4 ps after on a
counter carry flop (unbuffered netlist; the layout repairs hold).

Enterprise configuration after the cut, ``make synth CONFIG=enterprise UNIT=ers_dbg`` (same
flow): 100,073 cells, 18,094 flip-flops and the 16 single-port macros of the trace RAM;
``ers_dbg`` with its flattened modules 15,808, one-event bank 9,577, ``ers_dbg_halt`` 49,066
(10,726 flip-flops: six positions of the three rings, 1,529 bits each, and the 1,512-bit
snapshot), ``ers_dbg_occ`` 7,576 and its sum bank 7,384, ``ers_dbg_pconst`` 10,646; hold
+46.4 ps at the slow corner and -17.9 ps at the fast corner, on a data input of a trace RAM
macro (unbuffered netlist). Area 20,067 um^2 with the macros. The enterprise
configuration was not synthesized before the cut. The capture rings are the largest block of
the enterprise monitor; each ring stays below the wrappers' macro limit, so they remain
flip-flops.

The cut removes the read multiplexer that the register answer built over the 96 x 48 bits of
its snapshot port (a shift by a computed index, with no constant known inside the module) and
the eight counters without an index; no counter, register or feature changes, and
nothing of it is on a datapath handshake.

In the whole-top boot synthesis (the synthesis step of ``make pnr``, the unit as the top's
hierarchy keeps it) the monitor is 41,995 cells before the cut and 40,823 after (6,221 and
6,128 um^2): most of the read multiplexer that the unit synthesized alone builds is already
removed there, so the cut's gain in the engine is about 1,200 cells, far less than the unit
figures above.

Not over-built for boot, and kept: the capture rings are sized by the parameters (``N_SLOTS +
2`` entries of ``2*T_MAX``-symbol blocks: 4 entries, 1,796 bits of flip-flops in boot, each ring
in both configurations below the 4,096 bits from which the RAM wrappers use a macro, so a
wrapper would build the same flip-flops); the halt snapshot (432 bits in boot) likewise; the
counter and snapshot widths are the specification's (32, 48 and 16 bits) and every counter
increments in the cycle after its event, so no incrementer is shared (the snapshot takes every
counter in one edge, and a shared adder would need a multiplexer as large as the adders it
replaces); the trace RAM is 16 x 128 flip-flops in boot, as specified.

Wide configuration
------------------

The wide configuration (``P = 32``, ``N_SLOTS = 8``, ``T_MAX = 16``, ``N_SOLVERS = 4``) changes
no logic of the monitor; every block scales through its parameters:

* injection: ``INJ_LANES`` is ``P`` bits, the whole 32-bit register at ``P = 32``; the lane
  select, the XOR and the erasure flags are per lane, so the stage keeps one XOR level on the
  symbol path in front of its skid buffer, whose two entries are ``P`` lanes wide;
* capture rings: ``N_SLOTS + 2`` = 10 entries (6 in enterprise), the halt snapshot unchanged
  (``T_MAX`` = 16). The bound of the section "Hazards" rests on the buffer slots, whatever the
  number of solvers: the four solvers and the Chien search hold codewords that hold slots. A
  ring's arrays are separate flip-flop arrays: the solver-input ring's hold 6,790 bits in all
  (errata syndromes, erasure locator, counts, contexts, positions) and the solver-output
  ring's 5,160, each array at most 3,300 bits (``r_gamma``, 10 x 33 symbols; 3,720 bits with
  the parity an ``ers_ram_1r1w`` wrapper would add), below the 4,096 bits from which the
  wrappers use a macro, so a wrapper per array would build the same flip-flops;
* release gate: eight pairs of 8-bit counts; decided codewords whose first beat has not left
  are at most ``N_SLOTS + 3`` = 11 apart, far within the wrap;
* profile constants: the window layout holds ``P <= 32`` lanes (``SYN_SCALE0`` at byte
  offsets ``0x100-0x17F``, ``FORNEY0`` at ``0x180-0x1FF`` of each profile's block: full at
  ``P = 32``);
* counters, histogram (``T_MAX + 2`` bins) and trace (1024 entries) as in enterprise.

``make synth CONFIG=wide UNIT=ers_dbg SYN_JOBS=1`` (before placement, the synthesis summary;
measured on the monitor before the injection stage had its register stage): 140,485 cells,
26,660 um^2 with the trace RAM's twenty single-port macros; ``ers_dbg_halt`` 87,327 cells
(12,257 um^2: ten positions of the three rings), ``ers_dbg_occ`` 14,646, the one-event bank
10,512, ``ers_dbg_pconst`` 10,686, the trace block 738 cells and its macros (7,141 um^2). No
path failed setup at the slow corner. Hold +46.4 ps at the slow corner and -14.2 ps at the fast
corner at a data input of a trace RAM macro (unbuffered netlist, left to the layout's hold
repair).

Built and not built
-------------------

Built as described: every counter of the table, the trace with its seven event types, the
injection stage, the halt gate and snapshot, the profile constants in the window, both register
ranges; for RAM parity, ``PAR_INJ`` and its broadcast, the ``PAR_ERR`` counters and the trace
RAM's check (section "RAM parity"). ``EVENT_MASK`` bit 16 (type 0, no event) is writable and
has no effect.

Rebuild path (a next-release feature, architecture chapter, "Rebuild path"): built are the
counters ``CW_REBUILT``, ``CW_FALLBACK`` and ``CW_UNCHECKED``, the three flags of the
``CW_DECISION`` entry, the capture rings that take no skip token and pop only on Chien search
decisions (with the syndrome position kept in the solver-side entry), the rule that a rebuilt
decision never halts, and the release gate's counts per buffer slot. Cost: ``N_SLOTS + 2``
three-bit positions in the capture, ``N_SLOTS`` pairs of 8-bit gate counts instead of one
pair, a 3-bit slot register, and three one-event counters with their snapshots; not
synthesized since. Run: ``top_boot_dbg``, ``top_enterprise_dbg``, ``top_boot_regs`` and
``top_static``, every test passing, on streams that carry no skip token and no rebuilt
decision (the monitor sees the rebuild unit's streams only once the unit is in the engine);
the ring pairing with skip tokens and interleaved rebuilt decisions, the held first beat of
the halting slot and a rebuilt decision that does not halt were checked on the halt block
alone by a check that is not part of the test suite. Not run: a rebuild job through the
monitor.

Measured with ``top_enterprise_perf`` (``DecPerfTest``, ``DbgPerfTest``) on the monitor before
the injection stage had its register stage: RS(255,239) decode of 64 codewords at 16.0 input
bytes per cycle with AXI read busy 100%, the same with every counter, the trace and eight
snapshots running (1020 cycles either way); decode latency 48 cycles for an isolated codeword
and 81 for the worst of the 64 (target 48). The engine's present figures are in the README
("What works now (release 1.0 scope)"). Run: the boot and enterprise configurations' monitor
and decode benches and the enterprise performance bench. Enterprise synthesis of the monitor:
section "Area". Not run: an enterprise layout of the monitor; its capture rings
(``N_SLOTS + 2`` positions of 1,529 bits) and its trace RAM (1024 x 128, 16 single-port
macros) have not been through placement and routing.

