Read combiner and symbol packer (ers_rc)
========================================

Function
--------

``ers_rc`` takes the dispatched jobs from the queue manager on ``job`` in dispatch order,
announces each on ``order`` (to the output merge) when it takes it, and turns the job's read
streams into codewords:

* per-stream byte realignment: the read beats are bus-aligned; the bytes before the job's
  source address and after its last byte are dropped; any byte address is legal;
* the byte-to-symbol gearbox: GF(2^8) one byte per symbol; GF(2^10) symbols packed densely,
  LSB first (symbol ``s`` at bits ``10s..10s+9`` of the codeword's little-endian bit string, 5
  bytes hold 4 symbols); every codeword starts on a byte boundary and the unused bits of its
  last byte are ignored;
* decode framing on ``dec_out`` (decode and combine-and-decode jobs): ``z = (-n) mod P`` front
  pad lanes (``lane_vld = 0``, symbol 0), the ``n-p`` transmitted symbols, then ``p`` zero
  placeholders with ``era = 1`` for the punctured parity; lane ``l`` of beat ``b`` holds
  position ``n+z-1-b*P-l``, ``(n+z)/P`` beats per codeword;
* the erasure bitmap merge (jobs with a bitmap): bit ``t`` of a codeword's bitmap (LSB first,
  each codeword's bitmap on a byte boundary, contiguous per job) sets ``era`` of transmitted
  symbol ``t``;
* encode framing on ``enc_out``: ``(-k) mod P`` pad lanes, then the ``k`` message symbols,
  ``ceil(k/P)`` beats per codeword;
* the combiner (combine-and-decode, two or three copies): each copy is realigned on its own
  stream, the symbols are voted per lane (majority, or strict by the descriptor's flag), then
  framed as a decode codeword;
* rebuild jobs: the erasure position list is taken from the bitmap stream before the job's
  first codeword, handed to the rebuild unit on ``plist`` and its positions in range flagged as
  erasures in every codeword of the job, besides the punctured positions; the codewords are
  otherwise framed as decode codewords (section "Rebuild position list" below).

Every beat carries the codeword context: job slot, codeword index in the job, profile,
``discard``, ``last_cw`` (the job's last codeword), ``rebuild`` (a codeword of a rebuild job)
and ``buf_slot``: the count of codewords sent on ``dec_out`` since reset, modulo ``N_SLOTS``
(decode, combine-and-decode and rebuild codewords, discarded ones included, since each takes
a slot of the codeword buffer; encode codewords do not count and carry the next value). The
codeword buffer fills its slots in the same order, so ``buf_slot`` is the slot that the
codeword occupies there; errata rows and decisions are addressed by it.

Stream contract
---------------

The packer relies on the queue manager issuing, per job and per stream the job uses, exactly
one read command that covers the job's bytes: copy ``c`` reads ``count x cw_bytes`` bytes from
``src_c`` (``msg_bytes`` for encode jobs), the bitmap stream ``count x bmp_bytes`` bytes from
``bmp``. Copy 0 is used by every job, copies 1 and 2 by combine-and-decode jobs with two or
three copies, the bitmap stream by decode and combine-and-decode jobs with the bitmap flag.
The packer takes a stream's beats up to the beat with ``last``; ``first`` and ``slot`` are
checked by the bound checker only. A rebuild job uses copy 0 like a decode job and, when
``n_list`` is not zero, one read of ``2 x n_list`` bytes from ``bmp`` (the list) on the bitmap
stream, issued before its copy-0 reads; its bitmap flag is not used. For a combine job the
read engine must deliver the copies' beats of the same byte range close together (it
interleaves their bursts): the packer holds at most four beats of each copy.

Structure
---------

``ers_rc_ring`` (one per stream: four beats for each copy, two for the bitmap)
  Stores the stream's beats in a ring and tracks, in absolute bit addresses of the stream
  (modulo ``2^AW``, ``AW = log2(P) + 8``), the current output beat: ``base`` (bit address of
  lane 0; before the data on a codeword's first beat, where the pad lanes are), ``dstart`` (the
  beat's first data bit) and ``endm1`` (its last data bit). At a job start the job's first byte
  is ``{beats written, source address mod P, 000}``. Every update is one add: within a codeword
  ``base += m*P``, ``dstart = endm1 + 1``, ``endm1 += data bits of the next beat``; at a codeword
  boundary the next codeword starts ``8 x cw_bytes`` bits after the current one. A slot is free
  once ``dstart`` has passed it; a beat can be formed (``avail``) when the slot holding
  ``endm1`` has been written, or is being written in this cycle: the beat taken in a cycle is
  forwarded from the read stream into its (free) slot of the read-out window, so it can leave
  in the cycle it arrives. ``rd_ready`` is a register: a free slot while the stream is open.

``ers_rc_unpack`` (one per copy)
  Reads the ``P`` lanes at ``base``: the three ring slots from the slot of ``base``, a byte
  rotate by the byte offset, and per lane a 4-way select of the GF(2^10) bit offset (symbol bit
  addresses are even). No shifter is wider than a lane.

``ers_rc_bmsel``
  Reads the ``P`` bitmap bits at the bitmap ring's ``base``: slot select, byte rotate of three
  bytes, 8-way bit select.

``ers_rc_ctrl``
  Job intake and ``order``; six setup cycles derive the job's constants from its profile
  (``T = n-p`` or ``k`` symbols, ``z``, the first beat's lane masks, data bits per beat, strides
  in bits), overlapped with the previous job; the framing sequencer walks the beats of each
  codeword. Lane ``l`` of beat ``b`` is transmitted symbol ``t = b*P+l-z``: a pad lane for
  ``t < 0``, a data lane for ``t < T``, a punctured lane otherwise. The sequencer keeps the
  next two beats' lane counts one beat ahead, so each step is one compare or one small add.
  A beat leaves when every stream the job uses holds its data and the sink is free.

``ers_rc_list``
  The position list of rebuild jobs: intake from the bitmap stream, the ``plist`` output
  buffer, the prepared and the current entry table and the per-beat flag logic (section
  "Rebuild position list").

``ers_rc_out``
  Lane masking, bitmap merge and list flags into the output registers; the combiner's vote stage
  (``ers_rc_vote``); ``dec_out`` and ``enc_out`` share the payload registers (one of them is
  valid at a time).

Combiner
--------

For a combine-and-decode job the three (or two) copy rings fill independently; a beat leaves
when each copy holds its data. The three read-outs are registered in the vote stage; in the next
cycle each data lane is voted by the job's rule, the descriptor's strict flag (``job.strict``,
which the queue manager sets only for combine-and-decode jobs):

=======  ==============================  ========================  =========================
copies   copies' symbols on the lane     strict = 0 (majority)     strict = 1
=======  ==============================  ========================  =========================
3        all three equal                 that symbol               that symbol
3        two equal, the third differs    the two's symbol          the two's symbol, erasure
3        no two equal                    copy 0's symbol, erasure  copy 0's symbol, erasure
2        equal                           that symbol               that symbol
2        different                       copy 0's symbol, erasure  copy 0's symbol, erasure
=======  ==============================  ========================  =========================

With two copies the two rules are the same: a disagreement is always an erasure. A data lane's
``era`` is the bitmap bit OR the vote's erasure. The rule is taken with the job (setup step 0,
then the job constants at the job's start) and travels with each beat into the vote stage, so
jobs of either rule follow each other back to back without a gap. The vote stage adds one cycle
of latency to combine jobs only: the single-copy path bypasses it, and the vote stage takes a
beat every cycle, so neither path loses throughput.

Rebuild position list
---------------------

A rebuild job (``job.opcode`` rebuild; ``job.n_list`` entries at ``job.bmp``, an even address)
sends exactly one list on ``plist`` (``ers_plist_if``, ``NL = AXI_DW/16`` entries per transfer)
before its first codeword leaves on ``dec_out``:

* intake: while the job waits in the setup registers and the bitmap stream has delivered the
  running job's last beat (the bitmap ring is closed and the job does not use it), the list
  intake takes the stream (its ``ready`` and the ring's are never high together) up to the
  beat with ``last``. The job starts only after that beat (one cycle later at the earliest);
  its streams' beats are stored ahead meanwhile as for any prepared job;
* transfers: each list beat leaves as one transfer of its ``NL`` 16-bit entries (``pos[q]`` the
  bus beat's bytes ``2q``, ``2q+1``), ``en`` marking the entries of the list: the first beat
  starts at byte ``bmp mod (AXI_DW/8)``, the list ends after ``2 x n_list`` bytes; ``last`` on
  the beat with the stream's ``last``; ``slot`` and ``prof`` are the job's. An empty list
  (``n_list = 0``, no read) sends one transfer with ``en = 0`` and ``last``. A beat with an error
  response (or a parity error) sends zero entries with ``en = 0``, and the job's codewords are
  marked ``discard`` like those of a job with a bitmap read error; a read cut short ends with
  its dummy ``last`` beat, so the job still sends one list with ``last``;
* the output is an output register and a skid entry: a list beat a cycle while the rebuild
  unit is ready; the stream's ``ready`` (a register) drops only when the rebuild unit is not;
* order: the job's first beat waits until its list's final transfer has been accepted
  (``hold``, released by the final transfer that carries the job's slot). With the rebuild
  unit ready the first codeword's first beat leaves two cycles after the list's last beat
  (the job starts in the next cycle, the beat in the one after); when the list was taken while
  the previous job was still running, no cycle is lost between the jobs;
* entries: each entry ``i`` of the list in range (``p <= i <= n-1``, bits 15:10 zero) is kept in
  the prepared table (``2 x T_MAX`` entries: entry ``j`` of the list from lane
  ``(j + bmp/2) mod NL`` of list beat ``(j + bmp/2) / NL``) as row ``(n+z-1-i) >> log2(P)`` and
  lane ``(n+z-1-i) mod P``, with a valid bit; out-of-range and repeated entries are kept or
  dropped without report (the rebuild unit reports them: out-of-range entries are not flagged).
  The table moves to the current table when the job starts, so the next job's list can be
  taken while the current job runs;
* flags: lane ``l`` of beat ``b`` of every codeword of the job has ``era`` set when a valid
  current entry has row ``b`` and lane ``l``: a row compare per entry and an OR of the entries'
  one-hot lanes (``P x 2 x T_MAX`` AND-OR terms), no search; the punctured lanes are erasures as
  for any decode codeword, dummy beats carry no list flags.

Jobs in sequence
----------------

A job ends when its last codeword has left and every stream it uses has delivered its last
beat (streams still open are drained: their beats are taken and dropped). A stream that has
delivered its job's last beat while the prepared next job uses it already stores the next job's
beats behind the current job's (ring state ``NEXT``); for the current job such a stream counts
only the beats before the next job's first. The prepared job starts in the cycle of the
previous job's last output beat. Measured with one-codeword RS(255,239) jobs back to back: no
idle output cycle when the input keeps up.

Errors
------

``discard`` of a codeword is set when ``jobstat.failed[slot]`` is high, from the cycle in which a
beat of the job with an error response (RRESP not OKAY) is taken (for a beat stored ahead of the
job's start, from the job's first cycle), and after a cut read; it stays set for the rest of the
job, so a codeword of one beat that leaves in that cycle carries it too. A cut read is a stream
whose last beat has come (the read engine closes a command cut short by a failure with one dummy
beat, ``last = 1``, SLVERR) while the current beat still needs data from it: the codeword in
progress is completed with dummy beats (the lane framing of the profile, zero symbols, punctured
lanes still erasures), marked ``discard`` and ``last_cw``, and the job ends after its other streams
are drained. If the cut falls on a codeword boundary one whole dummy codeword is sent. ``discard``
and ``last_cw`` can therefore rise within a codeword (never fall); a consumer takes them from the
``eof`` beat. Every other context field is constant over a codeword.

Pipeline, latency, throughput
-----------------------------

==============================================  ===============================================
quantity                                        value
==============================================  ===============================================
read beat handshake to ring                     0 cycles (forwarded; stored at the end of the
                                                cycle)
codeword's last data beat to its last beat      1 cycle (single copy), 2 cycles (combine)
valid on ``dec_out`` / ``enc_out``
output rate                                     one beat of ``P`` lanes per cycle
input rate                                      one bus beat per cycle and stream
idle cycles between jobs                        0 (next job's beats prefetched)
rebuild list: last list beat to the job's       2 cycles (rebuild unit ready; 0 when the list
first beat emitted                              was taken while the previous job ran)
list beat handshake to its ``plist`` transfer   1 cycle
==============================================  ===============================================

The unit-level figures below were measured before the read-out forwarding, when a beat reached
the read-out one cycle after its handshake; the forwarding takes one cycle off every latency
figure and changes no rate. The forwarding has been run at the top level only.

Measured at the unit level in simulation (Verilator, sources offering a beat every cycle,
sinks always ready; the unit harness is not part of the repository), ``P = 16``, from the first
to the last output beat:

* RS(255,239) decode, one job of 64 codewords: 1024 output beats in 1024 cycles, 1021 input
  beats (the framing's 256 lanes per 255 bytes make the output the limit);
* RS(255,239) encode, 64 codewords: 960 beats in 960 cycles;
* RS(528,514) in GF(2^10), 64 codewords: 2112 output beats in 2640 cycles, the 2640 input beats
  (660 bytes per 33-beat codeword: input limited, 16 bytes per cycle);
* three-copy RS(255,239), 64 codewords: 1024 output beats in 1024 cycles;
* 32 one-codeword RS(255,239) decode jobs back to back at random source alignments: 512 output
  beats in 535 cycles, set by the 536 input beats (16 or 17 per job): input limited, no idle
  cycle between jobs.

The same harness compares every output beat with the framing, gearbox, bitmap merge and vote
computed from the memory formats in Python (random profiles of both fields with shortening,
puncturing and one-beat codewords, random alignment of every stream, 70% source and sink duty,
SLVERR beats and cut reads) in both shipped parameter sets. Latency from the handshake of a
codeword's last input beat to its ``eof`` beat in the runs above (``P = 16``): 2 cycles on the
single-copy path where the input sets the pace (RS(528,514), one-codeword jobs), 2 to 4 cycles
where the output does and beats queue behind it (RS(255,239) decode and encode), 3 to 4 cycles
for three copies.

Timing: the read-out path is a register (``base``, ring slots, or the read engine's output
FIFO through the forwarding 2:1 select) through a 4:1 slot select, a P:1 byte rotate, a 4:1
bit select, the field select and the lane mask into the output register; the sequencer's
decision is a 5-bit compare per stream (with the stream's ``valid`` for the forwarded beat) and
the sink's ready, which enables the output registers and the address updates (one add each).

Wide configuration (P = 32, AXI_DW = 256)
-----------------------------------------

Nothing is written for the wide configuration: every size follows from ``P`` (with ``AXI_DW =
8 x P``) and ``T_MAX``, and every lane loop is a generate or a loop over ``P``. At ``P = 32`` the
sizes are:

=============================  ============================================================
item                           size at ``P = 32``
=============================  ============================================================
ring slot                      one 256-bit bus beat; four slots per copy (1,024 bits), two
                               for the bitmap (512 bits)
stream bit addresses           ``AW = log2(P) + 8 = 13`` bits (32 bus beats, 8 times the
                               four-beat ring), beat counters of 5 bits
symbol read-out                window of the three slots from ``base`` (768 bits), byte
                               offset 0 to 31 (32:1 byte rotate), 41 bytes after the rotate
                               (``10P + 6`` bits of GF(2^10) need 326), 4:1 bit select
GF(2^10) gearbox               320 bits of symbols a beat, 1.25 bus beats: the window
                               holds the furthest case (data start at bit 254 of a slot,
                               320 bits on, plus 6 bits of bit offset)
bitmap read-out                32 bits a beat from a 5-byte window of two 256-bit slots
front pad                      ``z = (-n) mod 32`` up to 31 lanes (the profile's 5-bit
                               ``pad``); encode ``(-k) mod 32``
list                           ``NL = 16`` entries a ``plist`` transfer; entry tables of
                               ``2 x T_MAX = 32`` entries of 12 bits (6-bit row, 5-bit lane,
                               valid); ``P x 2 x T_MAX = 1,024`` flag terms
=============================  ============================================================

The read-out window covers every case at any ``P``: the window's first slot holds ``base``, and
the last symbol bit lies at most ``(8P - 2) + 10P + 6 - 1`` bits on, below ``24P``. In GF(2^10)
an output beat takes 1.25 bus beats at any ``P``, so the four-slot ring behaves as at
``P = 16`` beat for beat.

Measured at ``P = 32`` in a unit-level simulation (Verilator; the harness, a flat-port wrapper of
``ers_rc`` with a Python model, is not part of the repository; sources offering a beat every
cycle, sinks always ready; the bound checker ``ers_rc_chk`` on), from the first to the last
output beat:

* RS(255,239) decode, one job of 64 codewords: 512 output beats in 512 cycles (``z = 1``, 8
  beats a codeword);
* RS(255,239) encode, 64 codewords: 512 beats in 512 cycles (``(-239) mod 32 = 17`` pad lanes);
* RS(528,514) in GF(2^10), 64 codewords: 1,088 output beats in 1,320 cycles, 32.0 input bytes a
  cycle (input limited: 660 bytes, 20.6 bus beats, per 17-beat codeword);
* three-copy RS(255,239) with a bitmap, 64 codewords: 512 output beats in 512 cycles;
* 32 one-codeword RS(255,239) decode jobs back to back at random source alignments: 256 output
  beats in 287 cycles, set by the input beats (8 or 9 per job): no idle cycle between jobs.

The same harness compared every output beat and every ``plist`` transfer with the framing,
gearbox, bitmap merge, vote and list flags computed in Python from the memory formats: eight
runs of 60 to 80 jobs mixing all four opcodes over eight profiles (both fields, ``n`` from 17 to
1023, shortening, puncturing up to 9, one-beat codewords, lists of 0 to 63 entries with
out-of-range entries), random alignment of every stream, source and sink duty from 40% to 100%;
no mismatch and no assertion failure. It does not drive error responses or cut reads (the
top-level error tests do). At the top level, the wide build's combine, puncture, short-codeword
and GF(2^10) cases (``top_wide_main``: ``DecCombineTest``, ``DecPunctureTest``,
``DecShortCodewordsTest``, ``Gf10JobsTest``, ``Gf10ProfilesTest``) pass.

Timing at ``P = 32``: the stock flow's synthesis of the unit through the same flat-port wrapper
(``make synth CONFIG=wide UNIT=ers_rc`` stops at elaboration, see "Parameters"), timed as
``make sta`` then timed a unit (2.0 ns, 30% of the period outside each port): setup met at the slow
corner, worst slack +171 ps, on the path from a read stream's ``valid`` (an input, 600 ps
external delay) through the ring's ``avail``, the sequencer's ``go``, its fanout to the rings'
address updates, to a ring's ``rd_ready`` register. The read-out path (slot select, 32:1 byte
rotate, bit select, mask) is not among the 20 worst paths. Hold at the fast corner before
placement (ideal clocks): -4.2 ps on an output register's data pin, left to the layout's hold
repair. 72,953 cells, 7,855 flip-flops, 9,315 um^2 before placement; no RAM (the rings are
registers). The decode pipeline budget of the specification is unchanged: a beat leaves in the
cycle its last data arrives, one cycle more for combine jobs.

Hazards and ordering
--------------------

* ``job.ready`` is low while a job waits in the setup registers or ``order`` is not yet taken,
  so ``order`` carries the jobs in exactly the order they were taken.
* A ring slot is overwritten only when the current beat's data start has passed it; the read
  of lanes before the data start (pad lanes) may see a newer beat and is masked.
* The profile's constants are read once, in the setup cycles; the profile is locked while the
  job is in flight, so they cannot change.
* A job's beats on a stream are only counted for it up to its own last beat: a cut read cannot
  borrow the next job's beats.
* The bitmap stream carries the jobs' bitmaps and lists in dispatch order. A rebuild job's list
  is taken only once the running job's bitmap beats have all come, and the job starts only
  after its list's last beat; the next job, whose bitmap beats follow the list, is taken into
  the setup registers only after that start.
* ``plist`` transfers leave in job order; a job's ``hold`` is released by the final transfer of
  its slot (a slot is not reused before its job has retired), so a following job's list in the
  buffer cannot release it.

Resources
---------

Four-beat rings for three copies and a two-beat bitmap ring (``14 x 8P`` bits), three read-outs,
the vote stage (three beats of ``P`` symbols), the output registers and the sequencer. The list
intake adds two ``plist`` payload registers (``8P + P/2 + 6`` bits each) and two entry tables of
``2 x T_MAX`` entries (row, lane and valid: 12 bits each in the enterprise configuration). Scratch
synthesis of the enterprise configuration: about 3,400 flip-flops and 27,000 cells before
buffering; of the wide configuration (``P = 32``, section "Wide configuration"): 7,855
flip-flops and 72,953 cells, of which the three symbol read-outs are 9,677 cells each.

Parameters
----------

``P`` (power of two, 4 to 32), ``AXI_DW`` (must be ``8 x P``: one bus beat per ``P`` GF(2^8)
symbols, true of the three shipped configurations), ``T_MAX``, ``N_PROFILES``, ``N_SLOTS``
(codeword buffer slots, 1 to 8); checked at elaboration, as is ``plist``'s ``NL = AXI_DW/16``,
and that the interfaces carry the unit's sizes: ``dec_out``, ``enc_out`` and ``prof`` its ``P``
(``prof`` also its ``T_MAX`` and ``N_PROFILES``), the read streams ``AXI_DW`` bits. A unit
elaborated on its own (``make synth UNIT=ers_rc``) takes its interface ports at the interfaces'
default parameters (those of the enterprise configuration), so in the wide configuration it
stops at elaboration rather than build a packer whose ports are cut to 16 lanes; the wide
figures above come from a flat-port wrapper.

Ports
-----

``job`` and ``order`` (``ers_job_if``), the read streams ``copy0_rd`` .. ``copy2_rd`` and
``bmp_rd`` (``ers_rddata_if``), ``prof`` (``ers_prof_if``), ``jobstat`` (``ers_jobstat_if``),
``dec_out`` and ``enc_out`` (``ers_sym_if``), ``plist`` (``ers_plist_if``: the position lists of
rebuild jobs, to the rebuild unit).
