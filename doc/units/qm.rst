Queue manager (ers_qm)
======================

Function
--------

``ers_qm`` serves ``N_QUEUES`` submission rings (SQ) of 32-byte descriptors and completion
rings (CQ) of 16-byte entries in host memory. It prefetches descriptors, chooses the next job
by weighted round-robin, checks the descriptor, dispatches the job into one of ``N_JOBS`` = 4
job slots (profile lock, read and write commands, the job to the packer), follows the job's
completion events, and writes its completion entry in submission order within its queue. It
owns the queue registers and runs queue aborts. Prefetch, dispatch, command issue and retire
run concurrently: a job is fetched and dispatched while others are in flight.

Structure
---------

===============  ============================================================================
block            function
===============  ============================================================================
ers_qm_regs      queue registers, register bus answer, abort request and abort done
ers_qm_fetch     descriptor fetch commands, descriptor assembly, prefetch RAM, SQ head
ers_qm_disp      weighted round-robin, CQ reservation, descriptor checks, profile lock,
                 length and address arithmetic (``ers_qm_mul`` multipliers)
ers_qm_issue     per-slot command records; read, data write, status write and job outputs
ers_qm_jobtab    job table and retire table: per-slot state, completion events, order, errors
ers_qm_cpl       completion entry writer, CQ tail, interrupt coalescing, ``err_job``
ers_qm_pkg       sizes and the internal records (prefetch entry, dispatch result, entry)
===============  ============================================================================

Queue registers
---------------

The offsets are those of ``ers_reg_pkg`` (queue ``q`` at ``0x1000 + q*0x40``). The bus address
is the full 16-bit offset; an address outside the queue range, of a queue ``>= N_QUEUES``
or offset ``0x3C`` answers ``err``. Byte strobes apply to every write.

* ``SQ_BASE_LO/HI``, ``SQ_SIZE``, ``CQ_BASE_LO/HI``, ``CQ_SIZE``: refused (``err``, no effect)
  while the queue is enabled or active. Writing ``SQ_SIZE`` clears the SQ tail and, with it, the
  engine's SQ head and fetch pointer; writing ``CQ_SIZE`` clears the CQ head, tail and
  reservation pointer and sets the phase to 1. A size below 2 is refused. Reset sizes are 0,
  which leaves the ring unconfigured. A queue fetches only when both its rings are
  configured (a fetched descriptor must be able to complete) and dispatches only with a
  configured CQ.
* ``SQ_TAIL`` and ``CQ_HEAD`` doorbells: with the ring configured, a value not below the ring
  size is refused; on an unconfigured ring the value is stored (the size write clears it).
* ``SQ_HEAD`` (the descriptors accepted) and ``CQ_TAIL`` (the entries landed) are read-only; a
  write is ignored.
* ``Q_CTRL``: bit 0 enable; writing bit 1 starts an abort and clears the enable (a write with
  both bits set aborts). The abort bit is self-clearing and reads 0; the abort's end shows in
  ``Q_STATUS``. An abort write while the queue is still aborting starts nothing new. While
  ``Q_STATUS.CQ_ERROR`` is set the enable is held clear: a write of bit 0 is answered OKAY and
  not taken.
* ``Q_STATUS``: bit 0 active, the queue holds accepted work (a descriptor prefetched or being
  fetched, a job in flight or a completion entry not yet landed); bit 1 abort done; bit 2
  CQ error (see "Errors and abort"). Bits 1 and 2 are cleared by writing 1 (under byte strobe
  0); a set wins over a clear in one cycle.
* ``WEIGHT`` (reset 1; 0 counts as 1), ``ADDR_EXT`` (bits 63:40 of the five descriptor
  addresses, sampled at the dispatch grant), ``COAL`` (bits 7:0 count, 31:16 timeout).

A queue works while ``eng_enable`` (global ``CTRL.ENABLE``) and its enable are set: it fetches
and dispatches. Disabling stops both; jobs in flight complete and prefetched descriptors stay
until the queue is enabled again. The answer comes one cycle after ``req`` rises (registered
``ack``, ``rdata``, ``err``); a write takes effect at that edge.

Descriptor prefetch
-------------------

Each queue has ``PF_DEPTH`` = 4 prefetch entries in 1R1W RAM (``N_QUEUES x 4`` entries of
269 bits: the descriptor without its reserved bits 15:12 and 55:54, which the memory format
sets to zero and nothing reads, the SQ head after it, failed-fetch flag and response; bits
53:48 are the rebuild list length ``n_list`` and are kept). When the
array is larger than 4,096 bits (enterprise, wide) it is one RAM of register-file macros,
written whole with the descriptor's last beat, from an assembly register of the earlier beats at
128 bits; at 256 bits (wide) a descriptor is exactly one beat and is written as it arrives, with
no assembly register (a generate branch). When it is smaller (boot) it
is flip-flops, arranged as one array per beat position and one for the entry's state: each
beat is written into its reserved entry as it arrives, so no assembly register is needed, and
all arrays are read together. A running queue (not
aborting, both rings configured) with at least ``FETCH_MIN`` = 2 free entries (held and in
flight counted) and unfetched descriptors (``fetch pointer != SQ tail``) requests a refill. The
command generator takes one queue at a time by round robin and computes over four cycles (one
adder level per stage): the descriptors available ``(tail - fptr) mod size``, the distance to
the ring wrap ``size - fptr``, the distance to the next 4 KB boundary ``128 - addr[11:5]`` (the
base is 32-byte aligned, so a descriptor never crosses it) and the free entries; the burst is
the smallest of them (1 to 4 descriptors). The command (``RS_DESC``, slot 0, ``base + fptr*32``,
``n*32`` bytes) is offered to the read command issuer; when it is taken the entries are
reserved, the fetch pointer moves and the command is queued (up to ``FQ_DEPTH`` = 8
outstanding). One command every five cycles; several are outstanding at once.

Because entries are reserved at the command, the descriptor data are always accepted:
``desc_rd.ready`` is high except while a command cut short is closed. The beats (1 per
descriptor at 256 bits, 2 at 128 bits, 8 at 32 bits; bus-aligned, since descriptors are) are
assembled in a
register and the descriptor is written to the RAM with its last beat; then the SQ head
advances: the descriptor is accepted. A beat with ``RRESP`` SLVERR or DECERR, or flagged
``perr`` by the read engine ("RAM parity"), marks the descriptor's fetch failed. If ``last`` comes
before the expected final beat, the descriptor in
progress and the command's remaining descriptors are written as failed fetches (SLVERR), one
per cycle, with ``ready`` low; each of them is accepted and completes as a read error.

Arbitration and dispatch
------------------------

==========  ==========================================================================
stage       work
==========  ==========================================================================
D0          ``ers_wrr_arb`` over the eligible queues; the grant pops the queue's oldest
            prefetch entry (RAM read), takes the lowest free slot, reserves the next CQ
            entry (index and phase kept in the slot)
D1          the RAM read data, valid in D1, are captured into the D2 register (macro
            RAM); a flip-flop RAM's read register holds them through D2 (no pop comes
            before D2 has ended), so D2 reads it directly
D2          checks; a job whose profile is in ``PS_COMPUTING`` is returned (below);
            otherwise the result goes to the job table, and a passing job raises
            ``prof_lock.acq`` and writes its command header
D3, D4      ``count x cw_bytes``: two 8 x 11 partial products, then their sum
D4, D5      ``count x msg_bytes`` (encode) or ``count x bmp_bytes`` (bitmap) on the same
            multiplier, one cycle behind (D2 passes at most once every three cycles, so
            two jobs never need it at once)
D5          ``roundup16(count x cw_bytes)``; the lengths are written and the slot is
            queued for the read, data write and job outputs
D6, D7      status record address: low 32-bit sum with carry, then bits 39:32 with the
            carry into the address extension; D7 writes it with the record count and
            queues the slot for the status write
==========  ==========================================================================

A queue is eligible (registered) when it has a prefetched descriptor, its CQ credit allows one
more entry, its CQ is sized, and it is enabled with ``eng_enable`` or aborting; a free slot is
required for any grant. The credit is the ring-full test on the reservation pointer: the entry
after the next reserved one must not be the software head. Every job holds its reservation from
the grant until software has consumed its entry, so jobs in flight plus CQ occupancy stay below
the CQ size and a completion never waits for CQ space. The count is of ring entries: software
owns an entry by its phase bit once it is in memory, which may be before its B response has
landed and the CQ tail has advanced, and an entry it has consumed and returned with
``CQ_HEAD`` is free even while its job still waits for that B (the software head may pass the
CQ tail). Such a job is still in flight but no longer occupies the ring, so it is not counted;
a later reservation of the same index writes after it, on the same AXI ID. D0 grants only while D1 and D2 are empty, so
the registered eligibility always reflects the previous grant: one dispatch every three cycles
(one-codeword jobs need one per 16). The weighted round-robin gives a queue up to ``WEIGHT``
consecutive grants while it stays eligible. D1 is the capture stage of the dispatch path: the
checks start from a flop next to them, not from the RAM macro's output and its clock-to-output
delay.

Profile wait. A job whose profile is in ``PS_COMPUTING`` at D2 (and that passes the checks
before the profile check) is returned in that cycle: the prefetch entry goes back to the head
of its queue (its read pointer steps back, its count up), the slot is freed, and the queue's
reservation pointer and phase are restored (no grant came between, since D0 waits for D1 and
D2). The queue is then left out of the eligibility (registered) until the profile leaves
``PS_COMPUTING``; the next cycle D0 may grant another queue, so a computing profile costs its
own queue only, and the dispatcher three cycles. An aborting queue is eligible regardless (its
job completes as aborted without looking at the profile). The popped entry counts as held for
the refill arithmetic while it is in D1 or D2 (``pop_pend``), so a refill never reuses the entry
a return puts back. Jobs of the same queue stay in submission order: none is dispatched past
the returned one.

Checks, in priority order: parity error of the prefetch entry (``CPL_PARITY``, RAM 7, see "RAM
parity"), failed fetch (``CPL_READ_ERROR``, stream ``RS_DESC``, the fetch's response, tag 0; or
``CPL_PARITY``, RAM 0, tag 0 when a beat failed the reorder buffer's parity check), queue aborting
or slot marked aborted (``CPL_ABORTED``), opcode not encode,
decode, combine or rebuild (``CPL_BAD_OPCODE``), count 0 (``CPL_BAD_COUNT``), combine with
copies not 2 or 3 (``CPL_BAD_COPIES``), profile index ``>= N_PROFILES``, state not
``PS_VALID`` or ``n-k > 2*T_MAX`` (``CPL_BAD_PROFILE``), and for rebuild ``n_list + p > n-k``
(``p`` the profile's punctured count) or an odd list address, bit 0 of the bitmap address
field (``CPL_BAD_LIST``). A failed check gives a job without traffic: it keeps
its slot and CQ reservation, issues nothing, and completes with its status when its turn in the
queue comes. The copies field is ignored for encode, decode and rebuild jobs (``copies = 1`` in
``job_t``); the bitmap flag is ignored for encode and rebuild jobs, the strict flag for all but
combine jobs (``strict = 0`` in ``job_t``), ``n_list`` for all but rebuild jobs (``n_list = 0``
in ``job_t``). The list length is compared for every profile in parallel (a 7-bit sum of
``n_list`` and the profile's ``punct`` against its ``nk``, all from flops) and the result is
selected with the other profile fields, so the check adds one select to the D2 path. The lock
is raised in the cycle the profile is seen valid, so no profile write can slip between the check
and the lock; it is released one cycle after the slot is freed.

Command issue
-------------

``ers_qm_issue`` keeps each slot's command record (from D2 the ``job_t`` fields with the five
addresses' 40 descriptor bits and their common ``ADDR_EXT`` once; from D5 ``count x cw_bytes``
and ``count x msg_bytes`` or ``count x bmp_bytes``; from D7 the record count and the status
address's 40 low bits with the carry into the extension, added when the status command is
loaded) and four slot FIFOs of depth ``N_JOBS`` (one entry per slot at most, so they
never overflow), one per output, each with its own output register, so a stalled output never
holds the others:

* ``rdcmd``: per job, in order, the position list of a rebuild job (stream ``RS_BITMAP``,
  the list address, ``2 x n_list`` bytes; none when ``n_list = 0``), copy 0 (``src0``,
  ``count x cw_bytes``, or ``count x msg_bytes`` for encode), copy 1 and copy 2 (``count x
  cw_bytes``, combine with two or three copies), bitmap (``count x bmp_bytes``, when flagged);
  one command per cycle. The list goes first because the packer takes it before the job's
  first codeword; the read engine's pacing applies to the copy-0 reads as for decode. Descriptor
  fetch commands share ``rdcmd`` and take precedence (at most one every five cycles);
* ``data_wcmd``: ``dst``, ``count x cw_bytes``;
* ``status_wcmd`` (decode and combine): ``dst + roundup16(count x cw_bytes)``, ``count x 8``;
* ``job``: the ``job_t``.

Once a job has passed its checks all its commands are issued, even if the job fails or is
aborted meanwhile: the read engine, packer and write engine act on ``jobstat.failed`` for the
slot, and every command still gets its completion. The next job's read commands are issued as
soon as a slot is free, while the previous jobs run.

Job table and retire
--------------------

Per slot, control state (reset): busy, characterised (D2 done), profile lock held, failed,
aborted, ``out_done`` seen, last status record seen, read commands outstanding (0 to 4),
write commands outstanding (0 to 2), and the order mask (earlier jobs of the same queue whose
entries are not yet taken). Data (no reset, written at allocation and D2): queue, CQ index and
phase, tag, SQ head, interrupt request, encode flag, profile, count, status, error response, stream
and write side, codewords processed, symbols corrected, uncorrectable count. The symbols
corrected are counted in ``clog2((2^16 - 1) x 2 x T_MAX + 1)`` bits (19 at boot, 21 in
enterprise): a job has at most ``2^16 - 1`` codewords and a correctable codeword at most ``n-k
<= 2 x T_MAX`` corrected symbols; the entry's 32-bit field is the count zero-extended.

The completion inputs (``out_done``, ``rddone`` except ``RS_DESC``, ``wrdone`` except
``WC_CPL``, handshakes on ``rec``; not the write error reports, ``wrdone.err``, which act in
their own cycle) pass one register stage together, so their order is kept:
a job's last status record is counted before the status write's ``wrdone``, which follows it.
A slot is finished when it is characterised, no read or write command is outstanding,
``out_done`` has come (jobs with traffic) and the status record of its last codeword
(``ctx.last_cw``) has come (decode and combine jobs). Records with ``ctx.discard`` or reason
``UNC_DISCARDED`` are not counted; the others count a processed codeword, and add
``n_errors + n_erasures`` to the symbols corrected when correctable or one to the uncorrectable
count. An encode job reports ``count`` codewords when it succeeds, 0 otherwise.

A finished slot with an empty order mask is ready; the completion writer takes one ready slot
per cycle (round robin). The take frees the slot, clears the slot's bit in every order mask and
clears its failed state: all traffic of the job has completed, and the completion write that
follows must not be treated as the failed job's traffic.

Completion entries and events
-----------------------------

C0 take, C1 low address word (``CQ base + index x 16``, with carry), C2 high word, C3 the write
command on ``cpl_wcmd`` (16 bytes, channel ``WC_CPL``) and the entry's beats on ``cpl_wdata``
(one at 128 bits, four at 32) together. At 256 bits the entry is half a beat: one beat with
``nbytes`` = 16 carries it in its low 16 bytes (the stream is dense from byte 0, as the write
data interface defines), and the write engine's channel rotates it to the entry address's byte
offset in the bus word (0 or 16, as the CQ base is 16-byte aligned) with strobes on those 16
lanes only, so the other entry sharing the word is not written. C3 takes the next entry only
when both handshakes of the previous one are done (registered valids, so the data mover's ready
does not reach the take): one entry every two cycles at 128 and 256 bits, every five at 32
bits. Issued entries are remembered in
order (up to ``CPL_OUTST`` = 8); the ``WC_CPL`` wrdones come in command order, so each one
advances the CQ tail of the oldest entry's queue. Then, if the descriptor asked for an interrupt
(descriptor bit 7; a failed fetch counts as asking), the entry counts toward the queue's
coalescing: ``cq_event[q]`` pulses when ``max(COUNT, 1)`` entries are pending or, with fewer,
``TIMEOUT`` cycles after the first pending one landed (``TIMEOUT = 0``: at once). ``err_job``
pulses when an entry with an error status lands, when an entry's own write had an error
response (it still counts as written, and its queue enters the CQ error state), and when a
queue's abort is done.

The entry (``CPL_*`` positions of ``ers_pkg``): tag, status, queue, SQ head ((this
descriptor's index + 1) mod SQ size; with a failed parity check of its bytes, the queue's SQ
head at dispatch), codewords processed, symbols corrected, uncorrectable codewords,
and, for ``CPL_READ_ERROR`` and ``CPL_WRITE_ERROR`` only, the response, the stream (the read
stream, or the write channel for a write error) and the write flag, for ``CPL_PARITY`` the RAM in
bits 115:112; phase bit 127, 1 on the
first pass over the ring.

Errors and abort
----------------

* Per slot, the job table keeps the failed and aborted flags, the first error (status,
  response, stream or channel, write flag) and the read and write commands outstanding; every
  command of a job gets its completion whatever happens to the job, so a slot is freed only
  when none is outstanding. A job's completion entry is therefore written only after every
  B response of its data and status writes and the end of every read it issued.
* ``rddone`` with SLVERR or DECERR marks the slot failed (``jobstat.failed``) and, if its
  status is still OK, records ``CPL_READ_ERROR`` with the response and the stream. A write
  error report (``wrdone.err``: a data or status burst answered SLVERR or DECERR, given by the
  write engine at the burst's B response, before its command's ``wrdone``) acts in its own
  cycle, like a parity report: the slot is failed from the next cycle, and ``CPL_WRITE_ERROR``
  is recorded with that burst's response, the channel and the write flag; a ``wrdone`` with an
  error response records the same from the command. A parity error report records
  ``CPL_PARITY`` with the RAM ("RAM parity"); a job fail of the datapath records its status
  (below). The first error or abort of a job wins; read before write before parity before
  job fail before abort in one cycle. The read engine does not wait for ``rddone``: it stops
  the job's bursts from the cycle after the first data beat with an error response, and the
  write engine from the cycle after a data or status burst's B response with an error (data
  mover chapter); with ``jobstat.failed`` the read engine, the read pacing and the packer cut
  the job as well, so an error in mid-command cuts the job at once.
* Failed descriptor fetches and commands cut short, as above: the descriptor is accepted and
  completes as ``CPL_READ_ERROR``, stream ``RS_DESC``, tag 0; the queue keeps running.
* Once a job has passed its checks all its commands are issued, even if it fails or is aborted
  meanwhile; the data mover turns those of a failed slot into no traffic (no burst is issued,
  a dummy entry or a marker closes the command). No command is withdrawn.

Queue abort. Writing ``Q_CTRL.ABORT`` stops the queue's fetch at once (commands already taken
complete and their descriptors are accepted) and its dispatch at the next grant; other queues
are not touched. Every busy slot of the queue that is not finished is marked failed and
aborted in the cycle after the write, and the data path cuts it short: the read engine issues
none of its remaining bursts and drains the outstanding ones into the reorder buffer, the symbol
packer completes a codeword in progress with dummy beats and marks the job's codewords
``discard``, codewords already past the packer are released without a data write (the write
engine issues no further burst for a failed slot; bursts whose AW is sent complete with
``WSTRB = 0`` where their data are gone), and the solver rotation and the buffer's in-order
release are untouched because every codeword still passes every stage. Such a job completes as
``CPL_ABORTED`` when its outstanding commands, ``out_done`` and its last record have come.
Prefetched descriptors of the queue are dispatched as jobs without traffic and complete as
``CPL_ABORTED``; jobs already finished keep their status. When nothing accepted is left of the
queue (no prefetched or in-flight descriptor, every reserved CQ entry landed) abort done is set,
the abort bit clears and ``err_job`` pulses (ERR_CAUSE.JOB and the error interrupt). Descriptors
not yet fetched stay in the ring; the queue stays disabled until software enables it again, and
then runs normally from the SQ head.

CQ full during an abort. No completion is dropped or overwritten: each aborted job writes its
entry in its CQ slot. Jobs in flight hold their CQ reservation from the grant, so their entries
are written whatever the CQ occupancy. A prefetched descriptor (at most ``PF_DEPTH`` = 4 per
queue) is dispatched only with a CQ credit, so with a full CQ the abort waits: ``ACTIVE`` stays
set and ``ABORT_DONE`` clear until software has consumed enough entries (``CQ_HEAD``) for the
remaining ones. Software that aborts a queue must keep consuming its CQ; at most ``N_JOBS +
PF_DEPTH`` entries follow the abort write. The ring registers stay refused until the abort is
done.

Completion entry write error. A completion entry whose own write answers SLVERR or DECERR
still counts as written (the CQ tail advances, so the ring's indices stay consistent with the
reservations), but the entry may be missing in memory. The queue then enters the CQ error
state: ``Q_STATUS.CQ_ERROR`` is set, ``Q_CTRL.ENABLE`` is cleared and held clear (no fetch, no
dispatch; jobs already dispatched complete and their entries are written), and ``err_job``
pulses (ERR_CAUSE.JOB, error interrupt). Software reads ``CQ_TAIL`` to find the entries that
landed, and clears ``CQ_ERROR`` (W1C) before it enables the queue again; to give up on the
queue it aborts it or disables it and reconfigures the rings once ``ACTIVE`` is clear.

Not built, or limited:

* The cut-short path of the descriptor arrival (``last`` before the expected beat) is kept for
  robustness; the data mover delivers every beat of a command, so it is not expected to run.
* Coalescing state (pending count, timer) is cleared only by a ``CQ_SIZE`` write; disabling a
  queue keeps it.

Contract with the data mover: descriptor fetch commands carry slot 0 and completion writes the
slot of their job, but neither belongs to a job's traffic: the read engine must not apply
``jobstat.failed`` to ``RS_DESC`` commands, nor the write engine to ``WC_CPL`` commands (the
queue manager clears a slot's failed state when it frees the slot, before the completion write
of the failed job is issued).

Rebuild jobs
------------

Opcode 4 (Architecture, "Rebuild path"). At dispatch the job passes the checks of a decode job
and then the list checks above; a job that fails them completes with ``CPL_BAD_LIST``, zero
counts and zero response, stream and write bits, with no data traffic. A passing job's
``job_t``: opcode ``OP_REBUILD``, copies 1, bitmap 0, strict 0, ``n_list`` from descriptor
bits 53:48, ``bmp`` the list address with the queue's ``ADDR_EXT`` (as for a bitmap),
``src0``, ``dst``, profile and count as for decode. It raises the profile lock as a decode job
does and expects ``1 + (n_list > 0)`` read commands, the data and status writes, ``out_done``
and the last status record; its completion counts codewords, symbols corrected and
uncorrectable codewords from the records as for decode (a rebuilt codeword's record has
``n_errors`` 0 and ``n_erasures`` = e). The trace's ``JOB_DISPATCHED`` event carries encode 0
and the check status (9 for a refused list) from the same dispatch result as for the other
opcodes.

Job fail of the datapath. ``jobfail`` (``ers_jobfail_if.dst``) is an input of the job table
next to ``perr``: a cycle with ``valid`` fails the job in ``slot`` with ``status`` (the rebuild
unit: ``CPL_BAD_LIST``, a position out of range or repeated) exactly as a read error does:
``jobstat.failed`` from the next cycle (no new reads, issued reads drained, the job's codewords
discarded), completion after the drain, in order. The status is taken only while the job is
still ``CPL_OK`` (an earlier read, write or parity error or abort keeps its status; in one
cycle it ranks after parity and before abort); response, stream, write bits and counts are
zero. As for parity reports, a pulse for a free slot or a slot without traffic is dropped;
the rebuild unit reports before any decision of the job leaves it, so the job has not
finished when the pulse comes (``ers_qm_chk`` checks it). It acts in its own cycle, like a
parity report.

RAM parity
----------

The queue manager owns one RAM, the descriptor prefetch (``PAR_PREFETCH``, 7), and fails jobs
for every RAM's reports (Architecture, "RAM parity"). Three paths:

* Job failure. ``perr`` (``ers_perr_if.dst``, ``N_PAR_RAMS`` entries in ``par_ram_e`` order)
  is an input of the job table. Each entry with ``valid`` and ``job`` fails the job in slot
  ``slot`` exactly as a read error does: ``jobstat.failed`` from the next cycle, no new
  traffic (the data mover and packer act on the flag), its codewords discarded, completion
  after the drain. The status becomes ``CPL_PARITY`` unless the job has an error status
  already; the entry's bits 115:112 (``CPL_PAR_RAM_LSB``) hold the RAM, the lowest among that
  cycle's reports for the slot; response, stream and write bits are zero, and so are the
  counts. Several RAMs failing for one job, or reports for a job that has failed or been
  aborted already, still give one completion (the first error names the job). Entries with
  ``job = 0`` do nothing here (the register block and the monitor take them); the addresses
  are not used.
* Descriptor prefetch. The popped entry's byte checks (``rd_perr``: in enterprise one wrapper
  for the whole 269-bit entry, 34 bytes; at boot one wrapper per beat position, four bytes
  each, and one for the entry's state, three bytes) are ORed in the fetch block and
  registered in D1 in both configurations, so that the D2 checks start from flops (at boot
  the beat words of an entry whose state, passing its check, says failed fetch are not used
  and not checked: a command cut short leaves them unwritten). A failing
  entry completes with ``CPL_PARITY``, RAM 7 and no data traffic, as a failed check does: it
  keeps its slot and CQ reservation, issues nothing and completes in its turn; the queue goes
  on. Its tag is the entry's when every byte holding the tag and the byte holding the
  failed-fetch flag passed (the flag must be trusted to know that the tag is a descriptor's)
  and the flag is clear, else 0. The byte indices follow from the stored layout
  ``pf_entry_t`` (named positions ``PF_BAD_BIT``, ``PF_HEAD_LSB``, ``PF_META_*`` and
  ``pfd_bit(DESC_TAG_LSB)``, checked against the structures at elaboration): enterprise, tag
  at entry bits 43:28, bytes 3 to 5, the flag at bit 250, byte 31; boot, the tag at bits 15:0
  of beat 1 (32-bit beats), its bytes 0 and 1, the flag at bit 0 of the state word, byte 0.
  When a byte holding the SQ head failed (enterprise bytes 31 to 33, boot the state's bytes 0
  to 2), the completion's ``sq_head`` is the queue's SQ head at D2 instead, which is at or
  past the descriptor (it was accepted): software never reuses a ring entry not yet fetched.
  The descriptor counts as asking for an interrupt, as a failed fetch does. The report goes
  out on ``perr_out`` entry 0 (``job = 0``, ``addr`` the RAM word address ``{queue, index}``),
  registered, one cycle after D2. Every used failing word is reported once: a pop is used
  when D2 consumes it, and a failing entry is never returned for a computing profile (its
  status is set ahead of the profile wait); a returned entry had passed its check, and each
  later pop of it that D2 consumes is checked again. The parity of the entry ranks first
  among the checks: nothing read from the entry can be trusted, its failed-fetch flag
  included.
* Descriptor beats with ``desc_rd.perr`` (the reorder buffer's check). The beat fails its
  descriptor's fetch as an SLVERR beat does (the descriptor is accepted and moves no data),
  but the stored entry keeps ``resp`` OKAY (``PF_RESP_PARITY``; a failed fetch otherwise
  always has an error response), and D2 completes it with ``CPL_PARITY``, RAM 0, tag 0. A
  beat with an error response in the same descriptor makes it a read error (read error
  first). The read engine reports the beat; the queue manager does not.

Status precedence. The dispatch checks set the first status (prefetch parity; failed fetch,
as read error or reorder-buffer parity; abort; opcode; count; copies; profile; rebuild list).
After that, the first read error, write error, parity report, job fail of the datapath or abort
of a job still ``CPL_OK`` names it; in one cycle they rank read error, write error, parity, job
fail (``CPL_BAD_LIST``), abort. The specification ranks the first four of these (memory
formats, completion entry); the job fail is put after parity here. ``ERR_CAUSE.JOB`` follows from
the entry's error status as for any error completion.

Latency. A job report acts in the cycle it arrives (the reports come from registers of their
units; the completion events pass one register stage first): ``jobstat.failed`` and the
status change at the next edge. The prefetch report leaves one cycle after D2, grant + 3
cycles; the descriptor completes with the latency of a failed check.

Why a report comes before its job's slot is freed. A report names the slot whose job owned the
word. The job table takes a report only for a busy slot whose job has traffic (characterised
with commands); as it takes reports one cycle ahead of the registered completion events, a
report that arrives no later than one cycle after the job's last completion event
(``rddone``, ``wrdone``, ``out_done``, the last record) fails the job before the slot is
finished and its entry taken. Every word a job needs is used before that: the reorder
buffer's beats of a job that has not failed are consumed by the packer before the job's last
codeword leaves it, and ``out_done`` comes from the output merge after the whole datapath
(``rddone`` marks the end of a command's R beats into the reorder buffer, not their delivery,
so it bounds nothing here); a write burst buffer beat is read for W before its burst's B
response, which precedes the ``wrdone``; codeword buffer rows and errata are read at the
release, before the codeword reaches the output merge; erasure flags are read by the decision
scan before the release. The exception is a job that has failed already: the packer drains
the beats of its streams still open after its cut last codeword, and those deliveries may come
after the job's last event, even after its slot has been given to another job. There the
argument does not hold, and the queue manager cannot tell two jobs of one slot apart. The
rule for the reporters is therefore: a word used after its job has failed (a drained beat of a
cut command) is reported with ``job = 0`` (it still counts for ``ERR_CAUSE.PARITY``,
``PAR_CAPTURE`` and the counters, and its job has failed already). The queue manager's guard
drops reports for a free slot or a slot without traffic, and ``ers_qm_chk`` flags every job
report that is not for a busy slot with traffic whose job has not finished (``a_par_live``),
so that a late report fails a simulation instead of a later job.

Cost. The prefetch RAM stores 33 parity bits per entry in enterprise (296 bits, seven 32 x 46
macros instead of six; 34 bits and 303 since the entry keeps ``n_list``, still seven) and 35
at boot (8 x 4 for the beats and 3 for the state: 280 flops more; the check now reads the reserved descriptor bits of the per-beat arrays, so synthesis
keeps them); the XOR trees are in the wrappers. The unit adds the ORs of the byte flags (33
or 35 inputs), three D2 flag registers, the popped entry's address register and the report
register, a 16-bit SQ head select, one bit of descriptor arrival state, and in the job table
a 4-bit RAM field per slot and the report decode (9 entries x 4 slots). Enterprise, ``make
synth CONFIG=enterprise UNIT=ers_qm SYN_JOBS=1`` (before placement), without and with parity:
52,239 to 53,087 cells, 7,425.3 to 7,633.9 um2 (+2.8%); the fetch block with its RAM 7,564 to
8,780 cells (1,461.9 to 1,696.5 um2), the dispatcher 8,546 to 8,797, the job table 661 to
677; worst setup slack +233.4 to +252.5 ps (the same path, the profile lock's acquire); hold
-1.1 ps at the slow and -51.4 ps at the fast corner at the prefetch macro's data input, as
before parity, left to the layout's hold repair.

Not built: the reports' addresses are not kept (the register block captures the first error);
with a failed SQ head the completion's ``sq_head`` is later than the descriptor's own.

State and buffers
-----------------

==============================  ==============================================================
state machine                   states
==============================  ==============================================================
fetch command generator         IDLE, CALC, SAT, MIN, OFFER (one command in preparation)
descriptor arrival              beat and descriptor counters, flush flag (cut command)
dispatch pipeline               valid bits D1-D7, D2 may hold
read command sequencer          current slot and the mask of its commands still to go
completion writer               valid bits C1, C2, the C3 output valids
queue abort (per queue)         idle, aborting, done (sticky until cleared)
CQ error (per queue)            clear, set (sticky until cleared; holds the enable clear)
profile wait (per queue)        none, waiting for one profile to leave ``PS_COMPUTING``
job slot (per slot)             free, allocated, characterised, finished; taken frees it
==============================  ==============================================================

=============================================  ===============  ===============
buffer                                         enterprise       boot
=============================================  ===============  ===============
prefetch RAM (1R1W), data and parity          32 x (269 + 34)  8 x (8 x (32 + 4)
                                               bits             + 19 + 3) bits, flops
descriptor assembly register                   128 bits         none
                                               (none at wide)
fetch commands outstanding (FIFO)              8                8
job table and command records                  4 slots          4 slots
slot FIFOs (rdcmd, data, status, job)          4 x 4            4 x 4
completion entries awaiting wrdone (FIFO)      8                8
=============================================  ===============  ===============

In synthesis the enterprise prefetch RAM (9,696 bits with parity; 8,608 without) is seven 32 x
46 register-file macros side by side (six without parity; Architecture, RAMs and macros); at
boot it is flops. Without parity the reserved bits of the boot per-beat arrays are not read
and synthesis removes them; with parity the byte checks read them. The area and timing
figures below are of the design before parity; those with parity are under "RAM parity".

Latency and throughput
----------------------

* Descriptor's last beat to dispatch grant: 2 cycles (idle dispatcher).
* Grant to check result and lock: 2 cycles; to the data write command and the job: 7 cycles;
  to the first read command: 8 cycles; to the status write command: 9 cycles.
* Last completion event of a job to its entry's write command: 5 cycles.
* Entry's ``wrdone`` to CQ tail and ``cq_event``: 2 cycles.
* One dispatch every three cycles, one entry written every two cycles (128 and 256 bits), one
  read command per cycle. A job returned for a computing profile costs the dispatcher three
  cycles; its queue waits, the others do not.

The table limits the jobs in flight to four; a one-codeword job holds its slot from the grant
to the take of its entry, so a short job's rate is four per slot lifetime.

Job rate of short jobs
----------------------

256 one-codeword RS(255,239) decode jobs with 0 to t errors each, 32 on each of the eight
queues (weight 1, rings of 64 entries), written while the engine is disabled, then the engine
enabled; enterprise, no back-pressure. Two measurements of that load:

* ``DecJobRateTest`` of the enterprise performance bench (``dv/run.py --only
  top_enterprise_perf --test DecJobRateTest``; memory read latency 2 cycles): window from the
  first data R handshake to the last completion entry's W handshake.
* A local test on the same build (the bench's memory model with its default read timing; not
  part of the suite), for the per-job breakdown from the AXI port: window from the first copy-0
  AR to the last completion entry's B response. Medians per job, before and after alike: copy-0
  AR to last source R 18 cycles, last R to first data W 38, first W to the data B 17, data B to
  status B 2, status B to the completion entry's AW 19, AW to its B 4.

======================================  ==================  ==================
                                        before              after
======================================  ==================  ==================
``DecJobRateTest``: window              6,142 cycles        6,049 cycles
completions per 1,000 cycles            41.68               42.32
input bytes per cycle                   10.628              10.792
local test: window                      6,166 cycles        6,056 cycles
cycles per job                          24.09               23.66
jobs in flight (copy-0 AR to entry AW)  3.98 on average     4.06 on average
copy-0 ARs apart (median)               23 cycles           22 cycles
======================================  ==================  ==================

The bound is the four job slots: four jobs are in flight all the time, and the rate is four
per slot lifetime, about 95 cycles from grant to take. Of these, the queue manager's own are
grant to first read command (10 cycles before, 8 after), the job table's event register and
the take (2 cycles from the last completion event) and the cycle from the take to the next
grant; the rest is the read (command to AR, memory, 16 beats), the datapath (38 cycles from the
last source beat to the first data beat on W), the write and its B response, the status
record's B, and the data mover's B-to-wrdone path. A job retires only after every write has its
B response and no read is outstanding (Architecture, "Job flow and ordering"), so these are
inherent to four jobs in flight.

* Change: the read, data write and job outputs start at D5 with the lengths instead of waiting
  for the status record address at D7 (the status write starts at D7 as before): two cycles
  less per slot lifetime, 1.5 % more completions per cycle (1.8 % in the local test).
* The three-cycle dispatch is not the bound: slots free about every 24 cycles, and a grant
  waits for D1 and D2 only when another grant came in the two cycles before. Letting D0 grant
  every cycle needs the eligibility, CQ credit and free-slot choice to see a grant of the same
  cycle and the returned-dispatch undo to cover two jobs in flight in D1 and D2; not done.
* Descriptor prefetch is not the bound: 32 descriptors are prefetched before the first grant
  and a queue is refilled with two entries free, one command every five cycles, far ahead of
  one job every 24 cycles.
* The slot is freed at the take of the completion entry, before the entry is written: the
  entry's address, write and B response (C1 to C3, then the data mover) hold no slot, and one
  entry every two cycles is written. The completion ring's credit is held until software
  consumes the entry, not the slot.
* Not removed: the job table's register stage on the completion events (it keeps a job's last
  status record before the status write's wrdone; taking from the unregistered events needs
  the counts and the status of the same cycle in the entry, one cycle per job, about 1 %), and
  the read command path from the lengths through the slot FIFO and the sequencer to ``rdcmd``
  (three cycles).

Timing
------

Every output is a register except ``prof_lock.acq_valid`` (and ``acq_prof``, a register bit):
the lock is raised in the cycle D2 sees the profile valid, and the profile unit refuses a
write to a profile acquired in that cycle, so no write can slip between check and lock. That
path runs from the D2 register through the profile-state select, the check priority and the
profile unit's lock compare into its answer register; ``acq_valid`` leaves the unit about
0.8 ns after the clock. No stage holds more than one 32-bit add.

The unit was synthesized alone in the enterprise configuration (Yosys and ABC mapping to the
ASAP7 RVT slow-corner cells, OpenSTA at 2 ns, no placement, no wire load, inputs 0.1 ns after
the clock, the prefetch RAM as flops): worst path 1.49 ns, 0.5 ns of slack. The deepest
paths:

* D0: weighted round-robin state, grant, queue encode, prefetch read pointer select, into the
  RAM's read register (1.49 ns; with the RAM macro this ends at its address pins);
* register bus address decode, register image select, byte-strobe merge and the write checks,
  into the ring configuration registers (1.46 ns);
* fetch CALC and SAT: the 8:1 base select and the 33-bit address add (1.44 ns);
* C2 to C3: the 8:1 base select and the 32-bit high-word increment (1.41 ns);
* D2 to D3: profile select and the 8 x 11 partial products of ``ers_qm_mul`` (1.40 ns; the
  multiplier now takes its operands through a 2:1 select, D2's or D3's, see "Area").

The ``ready`` inputs reach no register later than 0.65 ns after the clock.

The data mover's ``ready`` inputs only enable output registers and FIFO pops; the completion
writer does not use them at all (it starts an entry only when both output valids are low).

Area
----

The figures of this section and of "RAM parity" were measured on the design before the
rebuild opcode (263-bit prefetch entries, 33 parity bits in enterprise); the rebuild changes
(``n_list`` kept in the entry, the list length check, the list read, the job fail input) were
not synthesized.

Boot configuration, the unit synthesized alone by the stock flow (``make synth CONFIG=boot
UNIT=ers_qm SYN_JOBS=2``; ASAP7 cells before placement, from the Yosys statistics in the
synthesis reports). The flow keeps only modules of more than 5,000 cells; the other blocks are
counted in ``ers_qm``'s own cells. The per-block figures are from the same target with
``SYNTH_MINIMUM_KEEP_SIZE=0`` (every module kept, so nothing is optimized across a block
boundary; its totals are higher, the multiplier is counted in the dispatcher's row, and the
per-beat prefetch arrays keep their unread reserved bits, which the stock flow removes).

=============================  ===========  ==========  ===============  ===============
cells                          stock flow,  stock flow  every module     every module
                               before       after       kept, before     kept, after
=============================  ===========  ==========  ===============  ===============
ers_qm_fetch (with the RAM)    15,219       14,198      15,134           15,126
ers_qm_issue                   15,008       11,652      15,706           11,942
ers_qm_disp                    in ers_qm    in ers_qm   7,379            4,643
``ers_qm_mul`` (in disp)       1,224 and    1,272       2 x 1,224        1,224
                               1,272
ers_qm_jobtab                  in ers_qm    in ers_qm   4,291            3,941
ers_qm_cpl                     in ers_qm    in ers_qm   3,575            3,560
ers_qm_regs                    in ers_qm    in ers_qm   3,337            3,333
ers_qm's own cells             14,773       12,958      661              661
total                          47,496       40,080      50,083           43,206
=============================  ===========  ==========  ===============  ===============

Most of the unit is flip-flops with their enables and read multiplexers (a flip-flop with an
enable and a 4:1 or 8:1 read select is five to six ASAP7 cells): the prefetch RAM (8 x 263
bits of descriptors and state at boot) and the per-slot command records. What was cut, with no
feature, register or completion figure lost in either configuration:

* Command records (issue): the five 64-bit addresses are kept as their 40 descriptor bits and
  one 24-bit ``ADDR_EXT`` per slot; the four 32-bit lengths as ``count x cw_bytes`` and ``count
  x msg_bytes`` or ``count x bmp_bytes`` (27 bits each) and the record count (16 bits), from
  which the encode source, bitmap and record lengths follow; the status address as 40 bits and
  the carry into the extension, added (24-bit increment) when the status command is loaded; the
  slot field is the record's index. 541 bits a slot become 362; the dispatch pipeline carries
  40-bit destinations.
* Prefetch: the descriptor's reserved bits are not kept (275 bits an entry become 263; the
  enterprise RAM stays six macros). With a flip-flop RAM (boot) the beats are written into
  their entry as they arrive, without the 224-bit assembly register, and D2 reads the RAM's
  read register directly instead of a 263-bit copy of it.
* Dispatch: one multiplier for both lengths, used in D3 and D4 (the dispatcher passes at most
  one job every three cycles); the fetch pointer's next value is one adder on the selected
  queue instead of one per queue, and its wrap test compares with the distance to the wrap
  already computed instead of a 17-bit sum with the ring size.
* Job table: the symbols-corrected counters are 19 bits at boot and 21 in enterprise instead
  of 32 (see "Job table and retire").

Not cut: the completion writer's entry copies (C1, C2, output register; taking a new entry only
when the previous one leaves would delay the take, and with it the slot's release, whenever the
write port holds the entry back), the SQ head in each prefetch entry (a per-queue counter
instead costs more in enterprise, where the entries are macro bits), the prefetch depth and the
slot count (the specification's), and the per-slot adders of the completion counters (one
record a cycle updates one slot, so one adder behind a slot select would do; a few hundred
cells, left as they are).

Timing after the cut, same target: worst setup slack 316 ps at the slow corner (281 ps before),
hold at the fast corner -2.9 ps (-2.7 ps before; the job table's status register, left to the
layout's hold repair as before). With the earlier command issue of "Job rate of short jobs" as
well (the final design), the same target gives 40,251 cells (fetch 14,286, issue 11,727,
multiplier 1,272, ``ers_qm``'s own 12,966), worst setup slack 418 ps, hold at the fast corner
-3.2 ps (the job table's order mask).

Enterprise, ``make synth CONFIG=enterprise UNIT=ers_qm SYN_JOBS=2`` (stock flow, the prefetch
RAM six 32 x 46 macros before and after): 58,956 cells before, 52,239 with both changes;
issue 15,036 to 11,719, dispatcher with its multipliers 8,304 to 7,274, fetch with the RAM
7,489 to 6,707, completion writer 6,504 to 6,413, queue registers 13,530 to 13,518,
``ers_qm``'s own (job table among them) 8,093 to 6,608. After: worst setup slack 233 ps, hold
-2.1 ps at the slow and -51.9 ps at the fast corner at the prefetch macro's data input, as
listed in the known issues before the change.

Wide, ``make synth CONFIG=wide UNIT=ers_qm SYN_JOBS=1`` (the design with the rebuild opcode and
RAM parity; the prefetch RAM seven 32 x 46 macros, no assembly register): 53,392 cells,
7,635.5 um2 (queue registers 12,947, issue 11,959, fetch with the RAM 8,182, dispatcher 9,081,
completion writer 6,542, job table 677, ``ers_qm``'s own 4,004). Worst setup slack +80.9 ps at
the slow corner, on ``prof_lock.acq_valid``, a path from input port to output port (the
profile configuration input through the D2 checks to the lock), timed with the unit run's
external delays at both ends; the worst path into a register +332.4 ps (profile constants
into the dispatcher's multiplier). No fetch or completion path is among the 20 worst (all
above +377 ps). Hold +30.2 ps at the slow corner and -38.1 ps at the fast corner, at the
prefetch macro's data input, left to the layout's hold repair as in enterprise.

Checkers
--------

``dv/sva/ers_qm_bind.sv`` binds valid/ready checkers on ``rdcmd``, ``desc_rd``, ``data_wcmd``,
``status_wcmd``, ``cpl_wcmd``, ``cpl_wdata`` and ``job``, one-hot checkers on the three arbiters
(dispatch, fetch, completion), and ``ers_qm_chk``: completion events only for busy slots and
within their expected counts; order masks over busy slots only; entries taken oldest first per
queue (against an allocation sequence kept in the checker); per queue, reserved entries not
yet consumed by software below the ring size (counted in the checker from allocations, returns
and the software head's moves, so that a head past the CQ tail is counted right) and a landing
only for a reserved entry; prefetch
entries held plus in flight within the buffer; every descriptor fetch command 1 to ``PF_DEPTH``
descriptors long, within the ring (no wrap) and within one 4 KB page; descriptor data and
completion landings only with an outstanding command; the lock raised only for a valid profile;
``failed`` only on busy slots; ``eng_idle`` only with no busy slot; a returned dispatch frees
only the slot allocated for it (busy, not characterised, not taken, no allocation in the same
cycle), the credit count takes the return back, and a queue waiting for a computing profile is
never granted unless it is aborting.
Job fails (``ers_qm_chk``): every ``jobfail`` pulse names a busy slot with traffic whose job
has not finished (``a_jf_live``) with a status other than OK (``a_jf_status``), and the slot is
failed with an error status in the next cycle (``a_jf_fails``); an entry taken with
``CPL_BAD_LIST`` has zero bits 117:112 and zero counts (``a_cpl_bad_list``).
Parity (``ers_qm_chk``): every report with ``job = 1`` names a busy slot with traffic whose
job has not finished (``a_par_live``, the rule of "RAM parity"), and the slot is failed with
an error status in the next cycle; the prefetch report comes exactly one cycle after each
dispatch result of ``CPL_PARITY`` with RAM 7 and at no other time, with ``job = 0``; an entry
taken with ``CPL_PARITY`` has a RAM number below ``N_PAR_RAMS`` in bits 115:112, zero bits
117:116 and zero counts.

Tests run
---------

Rebuild opcode (dispatch checks, list read, job fail input, with ``jobfail`` tied idle at the
top until the rebuild unit drives it), with every bound checker on (the job-fail assertions of
``ers_qm_chk`` among them): Verilator ``-Wall`` and slang lint clean for the queue manager in
both configurations; ``top_static`` 5 of 5; ``top_boot_traffic`` 26 of 26 and
``top_boot_errors`` 27 of 28 (``AbortSolverTest``, the known failure), ``test_rbd_desc_checks``
among them; enterprise, ``DescChecksTest``, ``ParPrefetchTest`` and ``ParPrefetchAllTest`` of
the traffic bench and ``ReadErrorTest``, ``DescErrorTest``, ``DescCheckOrderTest``,
``RbdDescChecksTest`` and ``DiscardReadErrorTest`` of the error bench, 8 of 8. Not exercised
yet: the list read and the job fail (they need the packer's list path and the rebuild unit),
and a rebuild job that passes its checks. ``test_desc_checks`` now uses opcode 5 as its
second invalid opcode, 4 being rebuild.

RAM parity (the design of "RAM parity" above, on the shared parity definitions, before the
other units' parity logic): ``make lint`` and ``make elab`` pass in both configurations. With
every bound checker on (the new parity assertions of ``ers_qm_chk`` among them), ``dv/run.py
--only top_boot_traffic --only top_boot_errors --only top_enterprise_traffic --only
top_enterprise_errors --test "Desc|Abort|Err|Prefetch|Ring|Cq"``: ``top_boot_traffic`` 2 of 2,
``top_boot_errors`` 16 of 19 (``AbortSolverTest``, the known failure; ``DiscardAbortTest``
and ``DiscardReadErrorTest`` fail reading the counter at 0x3700, which the monitor does not
answer yet after the counter area grew to 112 slots: not a queue manager path),
``top_enterprise_traffic`` 2 of 2, ``top_enterprise_errors`` 17 of 19 (the same two counter
reads fail; ``AbortSolverTest`` passes); the boot runs were repeated after the last change (a
failed fetch's beats not checked at boot) with the same results. The parity paths themselves
are not exercised by the suite on this design (no unit reports yet and no injection
register): they were checked, before that last change, by stand-alone
benches of the job table and of the prefetch block (not part of the suite: reports of two
RAMs in one cycle, read error and parity in one cycle, parity before a read error, abort
before parity, ``job = 0``, a report for a slot without traffic or a free slot, a report one
cycle after the job's last event, the dispatcher's PARITY status; descriptor beats with
``perr``, with ``perr`` and SLVERR, an injected byte 0 and all bytes in both configurations),
and on a local merge with the data mover's parity logic, the injection register and the
parity tests of the top-level bench (boot, ``--test`` for the prefetch, prefetch with ALL,
reorder buffer on a data and on the descriptor stream, data and record burst buffers, and the
abort race; enterprise, the same less the descriptor-stream and ALL cases, which the bench runs
at boot only): every completion, tag, RAM field and the absence of traffic matched, and the
only mismatches were ``PAR_CAPTURE`` and the ``PAR_ERR`` counters, not built yet in the
register block and the monitor (``PAR_CAPTURE`` reads were taken as 0 locally); the two-RAM
case fails on the codeword buffer's report, not built yet.

After the area cut and the earlier start of the command issue (D5), with every bound checker
on (``ers_qm_chk`` among them): ``make lint`` and ``make elab`` pass; ``top_boot_regs``,
``top_boot_traffic`` and ``top_boot_errors`` 46 of 47 (``AbortSolverTest``, a known failure),
once after the area cut alone and once after both; ``top_enterprise_traffic`` 11 of 11,
``top_enterprise_perf`` (the five tests of the bench before the job-rate case was added) and
``top_enterprise_errors`` 31 of 31, and ``DecJobRateTest`` of the performance bench passes, all
after both changes. The earlier runs below are of the design before them.

At the top level (``dv/run.py``, Verilator, every bound checker on), in both shipped
configurations: the register, traffic and performance benches (``top_<cfg>_regs``,
``top_<cfg>_traffic``, ``top_enterprise_perf``) and the error bench (``top_<cfg>_errors``:
read, write, descriptor-fetch and completion-entry write errors, SLVERR on the third copy's last
burst of a combine job, a read error in mid-burst, profile rewrite in flight, profile wait,
core reset during a register access, ring wrap, doorbell races, CQ credit, queue interleaving,
4 KB bursts, reads outstanding, abort with traffic in flight, abort of prefetched jobs, abort
while a solver holds a codeword, abort with a full CQ, random errors and aborts,
descriptor-check order). Last run of the whole error bench: 21 of 21 pass in enterprise, 20 of
21 in boot, where the abort-in-solver test does not reach its corner (below). In an earlier
run the enterprise register bench hit its wall-clock limit on a loaded machine (its
queue-register test alone took 508 s); its tests were then run on their own and pass.

Stress test with long stalls (``test_stress_stalls``, traffic bench): up to three queues with
4-entry CQs, mixed encode, decode, bitmap decode and combine jobs, every AXI channel stalled at
random (probability 0.03 per cycle, up to 200 cycles), completions consumed at a 300-cycle
polling interval. It makes the software head pass the CQ tail (entries consumed by their phase
bit before their B responses), which the CQ credit checker's earlier count, taken from the CQ
tail, reported as a credit violation; the design's credit was right. The test passes in boot;
with it the boot traffic bench passes 11 of 11 and the boot error bench 19 of 21: the random
errors test (no abort done within 60,100 cycles, three writes open) fails the same way on the
design before this change, and the abort-in-solver test cannot reach the solver state through
the bench's public signals. Enterprise runs of the test and of the traffic bench are pending.

Reads outstanding and abort with traffic. On the design before the read pacing moved to the
read engine's scheduler, both tests passed (16 read bursts outstanding at most, copy 0 at 10;
the abort ended 8 jobs of queue 0, all as aborted, some cut short), each alone and in the whole
error bench, with the same simulated times and figures as a CI run on a fresh clone: the results
depend neither on the tests run before nor on the machine (the seeds are fixed per test name,
no wall-clock time or unseeded random number reaches the stimulus). They passed only because
the pacing had no effect there: its clear, counted from the last data W beat, fell inside each
job's first hold and took those beats out of the count. With the clear also restarted by each
copy-0 burst the pacing works (data mover chapter), and the abort test then failed: every
aborted job that had read its source had read all of it. By the design, the hold then acted at
the AR port, and the bursts already scheduled into the AR skid buffer (two) waited there and
were issued after the abort (not traced). With the hold at the scheduler both tests pass again
(enterprise: 16 outstanding, copy 0 at 10; 8 jobs aborted, at least one cut short; 31,290 ns
and 7,830 ns simulated, alone and in the whole bench alike; boot passes both too). The
earlier local failures (11 bursts outstanding with copy 0 at 7, no job cut short) came from
the design before the pacing's idle count restarted at each clear: with only that change taken
back the same runs give those figures again, and the data mover's pacing checker fires.

Last run (design with the hold at the scheduler): ``top_enterprise_errors``,
``top_enterprise_traffic`` and ``top_enterprise_perf`` 37 of 37; ``top_boot_errors`` and
``top_boot_traffic`` 31 of 32, the abort-in-solver test in boot not reaching its corner.

Abort while a codeword sits in a solver: the enterprise configuration reaches the corner by
timing (the test's pair of codewords in the two solvers, proven from the trace and the AXI
handshakes); boot does not (one solver of n-k = 8 iterations, whose window the bounds do not
resolve). Holding the codeword at the solver bank's output by stopping the write port does not
work in either configuration: with WREADY held low (and opened one cycle at a time, 64 times)
the pipeline stops at the Chien search, never at the solver bank (STALL_CSEE and STALL_PACK
equal CYCLES in every period, STALL_KES and STALL_ERA stay 0), because the codeword buffer's
slots bound the codewords past the packer and the Chien search's start, shadow and output
registers take them all before the solver bank would have to wait. This trial is not part of
the suite.
