Data mover (ers_dm)
===================

Function
--------

``ers_dm`` is the engine's AXI4 manager. Its read engine serves the queue manager's read
commands, one command stream each for the descriptor fetch, the erasure bitmap and copies 0 to 2.
It splits the commands into bursts, reorders the R data per stream and delivers each stream in
order to its consumer. Its write engine writes three byte streams to memory: codeword data, status
records and completion entries. It places the bytes at any destination alignment, tracks the B
responses and reports each command's completion. Two blocks feed the data and status streams:
the in-order output merge with the byte packer, and the status-record gatherer.

Structure
---------

=================  ===========================================================================
block              function
=================  ===========================================================================
ers_dm_rd          read engine: command FIFOs, data-command order list, burst scheduler, AR
ers_dm_rd_gen      burst generator of one read stream
ers_dm_burst       next burst length: 16 beats, 4 KB page and command limits
ers_dm_rob         reorder buffer: slot allocation, per-stream lists, R fill, read-out, rddone
ers_dm_rd_list     in-order list of one stream's reorder-buffer entries
ers_dm_merge       in-order merge of the encoder and decoder streams by job order
ers_dm_pack        byte packer of the data channel, byte promise
ers_dm_gather      status-record gatherer of the status channel
ers_dm_wr          write engine: three channels, AW arbiter, W engine
ers_dm_wr_chan     one write channel: command FIFO, realigner, burst buffer, burst issuer
ers_dm_wr_resp     B tracking per channel, wrdone per command
ers_dm_pace        read pacing: exact count of bytes ahead of the W port, copy-0 read latency
                   measurement, read-ahead allowance, limit per job slot
=================  ===========================================================================

Read engine
-----------

Commands. ``rdcmd`` (stream, job slot, byte address, byte length) is queued per stream. A
queue keeps the low bits of the length only: ``CW_IDX_W + CWB_W`` = 27 on a data stream (a
command reads at most the job's count times the bytes of one codeword, 65535 x 1279 < 2^27,
the queue manager's length width, which elaboration checks against it) and 8 on the
descriptor stream (a fetch reads at most ``PF_DEPTH`` = 4 descriptors of 32 bytes); the bound
checker asserts that the bits above are zero.
``rdcmd.ready`` is high while every queue has room, and the queues are deep enough never to
fill: a data stream's queue holds ``N_JOBS`` commands (a stream has at most one command per job
slot, and a slot is reused only after every command of its job has completed), the descriptor
stream's ``FQ_DEPTH`` = 8 (the queue manager's fetch commands outstanding), the order list
below ``N_JOBS x 4``. So a command is never refused, and the queue manager's ``rdcmd`` register
never holds a command, and the descriptor fetch commands behind it, for lack of room in another
stream's queue: a descriptor fetch waits only for its own burst's reorder-buffer slot. (Were a
data stream's queue to fill, for example with the write channel stopped and four jobs in
flight, the last job's copy-0 command would wait at ``rdcmd`` and hold every descriptor fetch
behind it.) The data-stream commands are also listed in arrival order, which is dispatch
order. The head of that list names the current job: only the data streams' commands of the
current job are scheduled, and the descriptor stream is scheduled at any time. A job's commands
therefore interleave, which keeps the copies of a combine job together, and the next job starts
once every burst of the current job is issued.

Bursts. A command covers the bus-aligned range from its address rounded down to
``addr + len``. ``ers_dm_rd_gen`` presents one burst at a time: at most 16 beats, never across
a 4 KB page, never beyond the command. The next burst follows in the cycle it is taken.

Scheduling. One burst a cycle is granted round robin among the streams whose burst is ready, of
the current job (or the descriptor stream; copy 0 only while the read pacing does not hold it),
whose list is below its cap, with a free reorder-buffer slot and room in the AR skid buffer.
A rebuild job's position list is granted whole before the job's copy streams: the list is the
only data command that the queue manager issues ahead of its job's copy-0 command, the packer
takes the whole list before the job's first codeword and the rebuild unit computes the job's
constants from it, so while the order list's head is a bitmap-stream command with bursts still
to grant, the copy streams request nothing (from the cycle after the list's last burst is
granted they do). A list that crosses a 4 KB page is two bursts, both granted ahead of copy 0.
At boot (one slot per stream) the second waits for the first to be taken by the packer's list
intake, which needs no read of the job. An erasure bitmap is issued after the copies and read in
step with them, so it reaches the head only after every copy command of its job has ended and
holds nothing back. No search is involved (a compare of the head's stream), and no other job
waits: the descriptor stream is scheduled meanwhile, and later jobs are read after the current
one in any case.
The grant allocates the lowest free slot and pushes the entry on the stream's list. The burst
leaves on AR with ``ARID`` = stream number, ``ARSIZE`` = bus width and ``ARBURST`` = INCR. AR
goes through a skid buffer, so ``ARREADY`` reaches no scheduling logic.

Reorder buffer. One ``ers_ram_1r1w`` of ``AXI_MAX_RD`` slots x 16 beats of ``AXI_DW + 2`` bits,
data and RRESP (256 x 130 bits at the enterprise set, 64 x 34 at boot). Every outstanding read
holds a slot, so ``RREADY`` is high after reset. AXI returns the bursts of one ID in order, so an
R beat with ``RID`` = s fills the oldest unfilled entry of stream s. Each stream's list keeps
three pointers into one circular array: push (scheduler), fill (R channel) and read (consumer).
Read-out takes at most one RAM read a cycle, round robin over the streams that have a filled
beat and room in their three-entry output FIFO. A slot is freed by the read of its last beat.
The RRESP of each beat travels with it to the consumer.

Slot caps and freedom from deadlock. The consumers take their streams in lockstep: the packer
of a combine job needs a beat of each copy, and a decode job with a bitmap needs both streams.
A stream the consumer waits for may therefore hold no entry, while the other streams hold
entries that cannot be consumed yet. Each stream has a cap, copy 0 ``AXI_MAX_RD - 1 - 2*OTHER``,
bitmap and copies 1 and 2 ``OTHER`` each (``OTHER`` = 2 from 8 slots, else 1), and the
descriptor stream 2 (1 below 8 slots). A job uses copy 0 and at most two of the other data
streams besides any stream that waits. The caps of the streams that hold entries then add up to
at most ``AXI_MAX_RD - 1``, so a slot is free for the waiting stream. The descriptor stream's
consumer takes its data independently of the data streams, so descriptor slots always come back.
Copy 0 has the large cap because encode and hard-decode jobs read copy 0 only: 11 slots of 16
(176 beats) at the enterprise and wide sets (2,816 and 5,632 bytes). At boot every stream gets 1
slot of 4.

Failed jobs. A job slot counts as failed in the read engine while ``jobstat.failed`` is high
for it, and from the cycle after an R beat of one of its data streams answers SLVERR or DECERR
(``err_beat`` from the reorder buffer) until the queue manager's ``failed`` of the slot falls
(the queue manager sets it from the error's ``rddone`` and clears it when it frees the slot,
after every read of the job has completed, so the mark never reaches the slot's next job). A
read error therefore cuts the rest of the job at once, not at the end of the command; the
bursts already issued still deliver all their beats (AXI), and the symbol packer discards the
job's codewords from the error beat on and completes the one in progress with dummy beats.
While failed, a data command of that slot issues no further bursts. Its remaining part is closed by a dummy entry that holds no slot: it
fills without R and reads out as one beat with ``last`` = 1, RRESP = SLVERR and zero data. The
stream issues no burst behind an unfilled dummy. Descriptor commands are never cut. The beats of
the bursts already issued are delivered.

Completion. ``rddone`` pulses one cycle after a command's last R beat, or after its dummy fills,
with the worst RRESP of the command's R beats (DECERR > SLVERR > EXOKAY > OKAY; a dummy beat
counts as OKAY). A dummy fills
only in a cycle in which no real command completes, so at most one ``rddone`` is due per cycle.

Output merge and byte packer
----------------------------

Merge. ``order`` (one ``job_t`` per job in dispatch order, from the symbol packer) fills a
four-entry FIFO of the jobs' kinds. An encode job's codewords are taken from ``enc_in``, a
decode or combine job's from ``dec_in``, up to the ``eof`` beat with ``ctx.last_cw``. One cycle
later ``out_done`` pulses for the job's slot. The selected beat goes straight to the packer's
first stage; the merge's ready signals come from the packer's skid buffer (a register) and the
job select.

Packer, two stages:

1. Lanes to bits. The lanes with ``lane_vld`` = 1 are contiguous in a beat (front pad first,
   punctured and unused lanes last). They are shifted down to lane 0 by the number of leading
   invalid lanes (``log2(P)`` mux levels) and packed LSB first, 8 bits a symbol in GF(2^8) and 10
   in GF(2^10), by the field of the codeword's profile. A skid buffer registers the chunk and its
   bit count, so ``in_ready`` is a register.
2. Whole bytes into bus beats. The chunk is shifted past the 0 to 7 bits left from the
   codeword's previous beat, and its whole bytes are appended after the bytes held in a byte
   accumulator (``DW/8 - 1 + ceil(P*10/8)+1`` bytes, 36 at the enterprise set, 72 at the wide set; a
   ``log2(DW/8)``-level byte shift). At ``eof`` the last byte is completed with zero bits, so
   each codeword starts on a byte boundary. A chunk is taken while the accumulator holds less
   than a beat. The first ``DW/8`` bytes of the accumulator and the appended chunk are offered
   on the byte stream as soon as they make a full beat, then the job's last beat with ``last``;
   that beat may be partial, or empty when no byte is left for it. The offered beat is a
   function of the accumulator and stage 1 registers only (never of ``ready``) and stays
   unchanged until taken, because no chunk is taken while a full beat is held. The write
   channel registers it (buffer write, or the W engine's bypass register), so the path from
   the stage 1 register runs through the bit and byte shifts and the channel's rotation into
   that register.

Discard. A codeword is discarded whole, as its first beat says. All its lanes are dropped, so it
gives no byte. ``discard`` can rise inside a codeword that the symbol packer cuts short (a failed
job); that codeword's bytes are still passed on, and the write engine clears the failed job's
strobes. Every codeword therefore gives exactly ``cw_bytes`` of its profile
(``ceil((n-p)*m/8)``), or none.

Promise. With the first beat of a codeword that is not discarded, ``prom_valid`` and
``prom_bytes`` = ``cw_bytes`` tell the data write channel that these bytes will follow. They do
not depend on the AXI write side: the codeword's source is already delivering it (the buffer's
release of a codeword runs to its end once started, and the encoder needs only read data, which
the read pacing below never holds back for good).

Status-record gatherer
----------------------

Each record becomes 8 bytes (``status_rec_t``, reserved fields zero) on the status channel's
byte stream, unless it is dropped (Architecture, "Codewords of a failed job"): a record with
reason ``UNC_DISCARDED`` (or a context flagged ``discard``, which the codeword buffer gives that
reason), or whose job slot has failed (``jobstat.failed[ctx.slot]``), is not written, so nothing
is written for a failed job. At ``AXI_DW`` >= 64 ``DW/64`` records fill a
beat. A beat is emitted when full or at the record of the job's last codeword, which ends the
job's stream with ``last``. That final beat holds the records gathered so far, and is empty when
no record is held. At 32 bits a record takes two beats. The records form the array at
``dst + roundup16(count x cw_bytes)`` (the queue manager's status command), 16-byte aligned,
so up to 128 bits the beats are full bus beats. At 256 bits the array may start in the middle
of a bus beat: the writer then realigns the beats like any other stream (Write engine, below),
its first and last beats carry partial strobes and a closing beat may follow the last record.
One record every two cycles at 64 bits and above, every three at 32 bits, is far above one per
codeword.

Write engine
------------

========  ============  ===========  ===============  =========  ===============  ==========
channel   AWID          buffer       burst from       promise    cut on failure   bursts
========  ============  ===========  ===============  =========  ===============  ==========
data      0             32 beats     1 beat           packer     yes              many
status    1             16 beats *   1 beat           no         yes              many
cpl       2             4 beats      4 beats          no         no               one
========  ============  ===========  ===============  =========  ===============  ==========

\* 8 beats, and bursts of at most 8, where 16 words of the status buffer with their byte parity
exceed the RAM wrapper's 4,096 flip-flop bits (256 bits: 16 x 324); Wide configuration, below.

The channels are one module (``ers_dm_wr_chan``) whose parameters choose, at elaboration, the
logic each channel has: the promise count (``PROMISE``, data channel only), the failed-job cut
with its zero beats, take-back, drain and marker (``KILL``, data and status), and the burst
cutting with its address advance and 4 KB carry, which the completion channel does without
(``ONE_BURST``): a completion entry is 16 bytes at a 16-byte aligned address (the CQ base is
16-byte aligned), so it never crosses 4 KB and is one burst of at most four beats, whose
address is the command's aligned down to the bus word (every channel's ``AWADDR`` is bus-word
aligned; the strobes select the entry's bytes, half a beat at 256 bits). A channel has none of the logic of a feature it does not use.
Measured with the boot register, traffic and error benches (``top_boot_regs``,
``top_boot_traffic``, ``top_boot_errors``; their line coverage merged): the completion channel's
instance has 71 line and branch points, of which 2 are never reached (the closing-beat branch
and the floor at zero of the bytes still to come, which aligned 16-byte entries never need),
against 103 and 21 with the same features switched off at run time only; the status channel's
has 92 and 2 (98 and 4), the data channel's 101 and 1 (103 and 1). The three benches pass as
they did with the run-time switches (42 tests, and ``AbortSolverTest``, the known failure).

Writer (per channel). A command (slot, byte address, byte length) is taken from a two-entry FIFO,
which keeps, like the channel's byte and beat counters, 27 length bits on the data and status
channels (as the read queues) and on the completion channel the bits of one burst of four beats
(``max(log2(4 x DW/8 + 1), log2(DW/8) + 4)``: 6 at boot, 8 at the enterprise set, 9 at the wide set;
the beat counters hold at least 16). Its output beats number ``ceil((off + len) / (DW/8))``, ``off``
being the destination's byte offset in the first beat. Each input beat (all full but the last) is
rotated left by ``off`` bytes and written into the burst buffer (``ers_ram_1r1w``) together with the
previous beat's bytes below ``off``. WSTRB covers exactly the bytes delivered, so the first and last
beats of an unaligned command carry partial strobes. After the command's last byte, a closing beat
holds the bytes past the last input beat. An empty beat that closes the stream after the command's
bytes (the packer's, when no byte was left) is taken without a write. If the stream ends short (a
failed job), the remaining beats are written with zero strobes. One beat is written a cycle, and
there is one idle cycle between commands.

Issuer (per channel). The command's output beats are cut into bursts of at most ``MAX_BURST``
beats that never cross 4 KB. A burst is queued for AW only when all its beats are guaranteed,
that is written into the buffer or, on the data channel, covered by promised bytes. Every input
beat but the last is full, so ``floor(pend / (DW/8))`` promised and not yet taken bytes guarantee
as many beats beyond the written ones. Once the promised bytes reach the end of the command, all
its beats are guaranteed. A burst goes when its full length is guaranteed, when at least the
channel's minimum is guaranteed (one beat on data, one gathered beat on status, 4 on
completion), or at the end of the command. The data channel's minimum is one beat because a
promise's whole beats are counted rounded down (below): with a larger minimum the codeword's
last full beat waited for the next codeword's promise, and that codeword's first beat then
waited behind it on W (one cycle on most codewords of a long job). A promise counts in the cycle it is made: its whole beats
(``floor(prom_bytes / (DW/8))``, never more than the exact count) are added to the guaranteed
beats, and the command is covered when the promise reaches its end (one compare of
``prom_bytes`` with ``bl - pend``, a difference of registers). The registered decision is the
queue entry itself: the AW arbiter sees it in the next cycle, and the command's issue state
(beats left, address, lag) advances when the arbiter takes it, so a channel issues at most one
burst every two cycles. A signed count ``lag`` of issued minus written beats gives the
guaranteed beats not yet issued: promised beats minus lag on the data channel, minus lag on the
others.

Freedom from deadlock. The W engine serves bursts in AW order and waits inside a burst for its
beats. Data beats depend on the codeword buffer, which starts a release only with room for its
status record, and the records leave through the status channel on W. A data burst whose beats
depended on a later release could therefore wait behind itself. Here every queued burst's beats
are written or promised. Promised bytes come from codewords whose release (or encoding) is under
way, so they reach the channel without waiting for W, and a burst being filled is the oldest of
its channel in the buffer, so there is room for its beats. Status and completion bursts are fully
written before they are queued.

AW arbiter. One queued burst a cycle, round robin over the channels, except that a status
burst is not granted while a data burst can go (Architecture, "Read pacing"): W follows AW
order, so a status burst granted first would put its beats ahead of data beats that are ready.
A burst needs room under ``AXI_MAX_WR`` outstanding, a tracker entry, a W order list entry and
room in the AW skid buffer; ``AWREADY`` reaches no arbitration logic. A marker (below) needs
only its tracker entry and issues nothing on AXI. The writes outstanding (from arbitration to
B) are an ``ers_credit`` counter: a unit taken by each burst queued for AW, given back by its B
response, ``avail`` (below ``AXI_MAX_WR``) from a register.

Status records drain. A status burst waits only in cycles in which a data burst can go (and the
arbiter grants a data or a completion burst). The data channel decides at most one burst every two cycles (its decision register is the queue
entry, and its issue state advances with the grant), so it requests in at most every other
cycle, and in the cycles between, a status burst with room is granted. Room (writes
outstanding, W order list, AW skid buffer) is freed by the B and AW handshakes and the W engine,
none of which waits for a status burst. The data channel can take every unit of room as it
frees only while it has a burst ready whenever one frees, that is while the W port is saturated
by data. Decode data cannot do so for long: the codeword buffer releases a codeword only with
room for its record, so once the gatherer and the status buffer are full, no decode data are
promised, the data channel's bursts run out and the status channel is granted. Encode data need
no records; a W port saturated by other jobs' encode data delays a decode job's last records
until that traffic pauses (its jobs are finite and its completions need no status record), but
nothing waits for itself, so there is no deadlock.

W engine. It reads the bursts' beats in AW order, one a cycle, as their channel's buffer holds
them, and loads the next burst with the current burst's last beat (bursts back to back). The next
burst is the W order list's head or, when the list is empty, the burst granted in this cycle,
which then skips the list: a codeword's first beat usually shares its bus beat with the previous
codeword's last bytes, so its burst can only be decided on its own promise, in the cycle before
the beat is written, and a trip through the list cost that beat a cycle on W. It feeds a
three-entry output FIFO that drives ``W`` and covers the RAM read latency. Each FIFO entry carries
the beat's channel (data or not) and job slot for the read pacing. A burst's first beat waits for
its own AW handshake. WSTRB is cleared for a burst of a failed job (data and status channels).

Read pacing (Architecture, "Read pacing" and "Read-ahead allowance"). The write port is the
engine's narrowest point: an RS(255,239) codeword takes 16 R beats, but its data and its status
record take 16.4 W beats. Without pacing the reads run ahead and the difference queues inside
the engine (reorder buffer, codeword buffer, burst buffer), which lengthens the latency of every
later codeword of a long job and buys no throughput. The pacing (``ers_dm_pace``) therefore
holds copy-0 bursts (ARID = copy 0) at the read scheduler while the bytes between the scheduler
and the write port reach the limit of the job being read:

    limit = ``K`` x (input bytes of one codeword) + max(0, n-k-16) x ``AXI_DW/8`` + allowance

with ``cw_bytes`` of its profile for decode and combine jobs, ``msg_bytes`` for encode jobs.
``K`` is ``PACE_KX4 / 4``, 3.5, chosen by measurement (Choice of ``K``, below); 6.75 at 256
bits (Wide configuration, below). A rebuild job takes ``PACE_KX4_RBD / 4``, 3 (5.75 at 256
bits, not measured): its codewords leave the rebuild unit some 20 cycles before a decode
codeword leaves the Chien search, and since the write port (data and records) is slower than
the R port, the limit sets the latency of a long job's later codewords (``RbdPerfTest``, Known
issues). The middle term, for decode and combine jobs only, covers the
solver's n-k iterations past the 16 of RS(255,239), with which ``K`` was chosen: a codeword of
more parity stays that many cycles longer between its read and its write. The allowance
covers the bytes still in memory, which count against the limit: the bytes that the R port takes
at full rate over the memory's read latency.

The count is exact. It is kept per job slot: it rises by the command bytes of each copy-0 burst
granted (the burst's bytes less those before the command's address in its first beat and after
its end in its last, which the burst generator forms from the offsets it keeps per command) and
falls by the strobed bytes of each data-channel W beat of the slot, never below zero. The W
engine tags each beat in its output FIFO with its channel and job slot, taken from the W order
list, which holds the bursts in AW order, so W beats are matched to their slot as W follows AW.
A slot's count is cleared by its copy-0 read command (the job's dispatch: every job reads copy 0,
and its first) and held at zero while ``jobstat.failed`` of the slot is high (a failed job's
codewords are discarded, and its writes carry no strobes). There is no timeout. The sum over the
slots is compared with the limit of the job whose copy-0 burst is presented.

The count runs in registered steps: the granted burst's bytes and the W beat's strobes; the
strobed bytes (a population count); the slots' counts; their sum. A grant is in the sum from the
third cycle after it, so a copy-0 burst is held for the two cycles after a grant (a copy-0 burst
of 16 beats takes 16 cycles of R, so this costs no read rate), and no grant is made on a sum that
lacks the one before: under a constant limit the sum never passes it by more than one burst. A W
beat is in the sum from the fourth cycle, so a hold lasts at most three cycles longer than the
exact count stays at the limit. The hold acts at the scheduler: while held, the copy-0 stream
requests no grant (a cut, which issues nothing, still does), and the other streams, descriptor
fetches included, are scheduled meanwhile. A held burst has no reorder-buffer slot and no AR yet,
so a job that fails or is aborted while its copy-0 reads are held is cut like any other. Holding
back reads is needed here and not at the symbol packer: a read whose data wait in the reorder
buffer has already had its R handshake, so only a read not yet issued keeps the backlog in
memory.

Latency measurement. Each copy-0 burst is one sample: the number of core cycles from the clock
edge of its AR handshake (``ARID`` = copy 0, at the unit's AR port) to the edge of its first R
handshake (``RID`` = copy 0), so a memory whose first R beat is taken ``L`` cycles after the AR
handshake reads ``L`` (the AR cycle is not counted, the R cycle is). AXI returns the bursts of
one ID in order, so a FIFO of ``AXI_MAX_RD`` entries in AR order pairs them: the AR handshake
writes an entry, each entry counts the cycles since (reading 1 in the cycle after its AR) and
saturates at the cap's latency, ``CAP_LAT`` = ``AXI_MAX_RD x 16`` cycles (256 at the enterprise
and wide sets, 64 at boot); the copy-0 R beat that starts a burst (the first after reset or after a
copy-0 ``RLAST``) pops the head entry. A sample ``x`` is the popped entry's count (so ``x`` <=
``CAP_LAT``). A first beat that follows an idle R cycle (no beat of any ID in the cycle before)
gives a direct sample: nothing on R was ahead of it, so its count is the memory's latency. A
first beat that follows another beat at once may have waited behind earlier bursts on R; that
wait is queueing at the R port, not memory latency, so such a sample bounds the memory's latency
from above only. At a memory that answers every burst ``L`` cycles after its AR, at the
earliest, and then as fast as R allows, every direct sample is ``L`` and every other sample at
least ``L``.

Measured latency. The measured latency (``PACE_STATUS.LAT``, below) is kept in whole cycles,
reset to 0, and is updated once per sample, with no averaging:

* a direct sample replaces it, up or down;
* any other sample replaces it only when lower. Counted as a rise, the wait on R would raise the
  allowance, so the reads outstanding, so the wait: the allowance would run to the cap;
* in a cycle with no R beat (of any ID) while a copy-0 burst awaits its first beat (the FIFO's
  head entry; the FIFO never fills, copy 0's list cap being below ``AXI_MAX_RD``), the head's
  count replaces it when higher. R is free, so that burst waits for the memory alone, and its
  direct sample will be at least its count.

A sample is at least 1, so the first copy-0 burst after reset sets ``LAT`` (it is a direct sample:
no other R beat precedes it at once, unless another stream's burst ends in the cycle before).
So with every burst answered after ``L`` cycles, ``LAT`` reads ``L`` from the first sample on.
A slower memory is in ``LAT`` from the first cycle in which a burst has waited longer than
``LAT`` with R idle, and rises with that burst's wait, one cycle a cycle, until its direct sample
arrives; each step is in the allowance four cycles later and in the limit five cycles later
(below). While the first bursts of a job wait, the allowance therefore grows by ``AXI_DW/8``
bytes a cycle, what the R port will take, and the bursts granted against it keep pace with R:
in a job read after the latency has risen, or after reset, R does not idle after the first data
for want of reads granted. A faster memory is in ``LAT`` from its first direct sample too, and
while R is saturated from the first burst that took less than ``LAT``.
This matters because an allowance above the memory's latency keeps that many bytes waiting in
memory, which keeps R busy: a measurement from direct samples alone would keep the allowance
(no direct sample comes), while the surplus drifts into the engine at the difference between the
R port's rate and the write port's and lengthens the latency of a long job's codewords. One
slow burst raises ``LAT`` to its wait until the next direct sample or faster burst.

Allowance. In measured mode (``PACE_CTRL.FIXED`` = 0) it is ``LAT x AXI_DW/8`` bytes (a shift),
which never exceeds the cap ``AXI_MAX_RD x 16 x AXI_DW/8`` (4096 bytes at the enterprise set,
8192 at the wide set, 256 at boot) since ``LAT`` <= ``CAP_LAT``; with ``PACE_CTRL.FIXED`` = 1 it is
``min(PACE_CTRL.BYTES, cap)``. ``PACE_STATUS.ALLOW`` reads the allowance in use, ``LAT`` the
measured latency (Registers, ``PACE_CTRL`` and ``PACE_STATUS``); both are registers. Until the
first sample after reset the allowance is 0 in measured mode: the limit is ``K`` codewords.

Registered steps of the limit. The sample is registered in the cycle after its R beat (a
waiting burst's count in the cycle after the wait cycle), the
measured latency in the next, ``LAT`` (a copy of it) in the next (PACE_STATUS.LAT changes three
cycles after the R beat), the allowance in the next (four cycles; ``PACE_CTRL`` is registered once before it, so a new
``PACE_CTRL`` value is in the allowance two cycles after it reaches the unit). The limit of each
job slot is a register, the ``K`` part plus the allowance, formed in the cycle after the
allowance changes: a sample is in the limit in use from the fifth cycle after its R beat. The
``K`` part of a job is computed when the packer announces the job on ``order`` (its opcode and
profile: ``K`` times ``cw_bytes`` or ``msg_bytes``, a constant factor), registered and written to
the slot in the next cycle, and kept until the job's last codeword has passed the merge
(``out_done``); the slot's limit is in use from the third cycle after the announcement, and until
then the job's copy-0 bursts are held. The longest path of the pacing is the comparison of the
sum with the limit of the presented slot into the scheduler's hold; the measured latency's step
is one compare of 9 bits (enterprise) and a multiplexer.

Encode jobs write more bytes than they read (``cw_bytes`` for ``msg_bytes``), so their bytes
inside the engine stay few. Their copy-0 bursts are counted and sampled like a decode job's:
at a long memory read latency the bytes granted and still in memory reach the limit, and the
allowance covers them.

Freedom from deadlock of the pacing. A hold needs the sum at the limit in use of the job being
read, ``J``, the current job of the read scheduler; every earlier job's bursts are all granted,
and later jobs have none. The limit in use is at least ``K`` codewords of ``J``'s input bytes
whatever the allowance (0 to the cap) and whatever cycle's allowance it was formed from: the
allowance can change during a hold (bursts already granted still return and give samples, and
``PACE_CTRL`` can be written), but it never takes the limit below ``K`` codewords, and its lag
of a cycle only means that the limit in use is formed from an allowance of the cycle before.
The argument below uses this lower bound only. Every codeword whose input bytes are all granted
reaches the write port without any further read: its other streams (bitmap, copies 1 and 2) are
never held, the packer forms a beat once the bus beat holding its last data bit is in (no
look-ahead), and the decode pipeline, the merge and the write engine never wait for a later
codeword (the data channel queues a burst only for written or promised beats, above; the status
records drain, above). Such a codeword's data lower the count by its ``cw_bytes`` (a decode or
combine codeword was counted with ``cw_bytes``, an encode codeword with ``msg_bytes``, fewer),
or its job fails and its count is cleared. So the counts of the earlier jobs fall to zero, and
``J``'s falls to the granted bytes of the one codeword whose input is not all granted, fewer
than one codeword of ``J``'s input bytes, below ``K`` > 1 codewords and so below the limit in
use: the hold ends. The allowance is bounded by the cap, so the count and the sum stay below
the largest ``K`` part plus the cap plus one burst, which their width holds (checked at
elaboration); an allowance that falls can leave the sum more than one burst above the new limit,
which only lengthens a hold by the bytes above it. The wait for a job's announcement ends too:
the packer announces job ``J`` once it has started job ``J-1``, that is once job ``J-2``'s
codewords have all been packed; the reads of ``J-2`` and ``J-1`` are all granted, so the
announcement needs no read of ``J``. A stall of the W channel holds copy-0 reads for as long as
it lasts (the data ahead are in the engine, as the pacing intends); the bound checker's hold
bound is stated in terms of the W channel's progress (Checkers).

Choice of ``K``. The bytes counted are those in memory (granted, not yet read), in the reorder
buffer, in the decode pipeline and queued at the write port. At a rate of ``r`` input bytes per
cycle and ``T`` cycles from a byte's grant to its W beat, the count is about ``r T``, so a limit
of ``K`` codewords holds the rate at about ``K x 255 / T`` as long as that is below the write
port's rate (255 input bytes per 16.44 W beats: 15.5 bytes per cycle). Above it, the data queue
at the write port and the latency of a long job's codewords grows; below, the rate falls with
``K``. ``T`` follows the decode pipeline's latency, so ``K`` was measured again when the Chien
search's decision scan shortened it. Measured with ``DecPerfTest`` (``top_enterprise_perf``,
RS(255,239), 64 codewords, the bench's memory answering reads in two cycles):

========================================  =====  =============  =========  ==================
pipeline (isolated latency)               ``K``  input B/cycle  read busy  latency (64), cyc
========================================  =====  =============  =========  ==================
before the decision scan (48 cycles)      3.5    12.92          80.8%      48 to 51
before the decision scan                  4      14.65          91.6%      47 to 49
before the decision scan                  4.5    15.56          97.2%      48 to 53
before the decision scan                  5      15.68          98.0%      48 to 61
with the decision scan (38 cycles)        3      12.82          80.1%      37 to 38
with the decision scan                    3.5    15.06          94.1%      37 to 39
with the decision scan                    4      15.62          97.6%      37 to 44
========================================  =====  =============  =========  ==================

The rows for 3.5, 4.5 and 5 before the decision scan were taken before the W engine's order-list
skip and the data channel's one-beat minimum burst, which took a cycle off most codewords.
``K`` = 3.5 holds the rate above the specification's 14 bytes per cycle with the write port
not saturated.

Read-ahead allowance measured. Bench ``top_enterprise_perf`` (``dv/run.py --only
top_enterprise_perf``), RS(255,239) decode, 64 codewords, at most 8 errors each, no
backpressure, the test memory's fixed read latency (AR handshake to first R handshake) set to 2,
64 and 128 cycles (``DecPerfTest``, ``DecPerfLat64Test``, ``DecPerfLat128Test``), measured
allowance (``PACE_CTRL`` at reset), ``K`` = 3.5; latency from a codeword's last data R handshake
to the W handshake of its first byte; ``PACE_STATUS`` read after the job:

=======  =============  =========  ============  ============  ==========  =================
memory   input B/cycle  read busy  latency (64)  latency (64)  isolated    PACE_STATUS
latency  (>= 14)        (>= 85%)   worst, cyc    median, cyc   codeword    LAT, ALLOW
=======  =============  =========  ============  ============  ==========  =================
2        14.85          92.8%      42            40            41          2, 32
64       15.38          96.1%      43            40            42          64, 1024
128      15.54          97.1%      45            41            42          128, 2048
=======  =============  =========  ============  ============  ==========  =================

Each test starts from reset, so the job's first bursts are granted under the limit of ``K``
codewords alone (892 bytes: four bursts of 256). While they wait for the memory, R carries
nothing and the first burst's wait raises ``LAT`` a cycle at a time (Measured latency, above),
so the allowance grows by 16 bytes a cycle and further bursts are granted at about the R port's
rate before the first data arrive: R does not idle inside the measured window for want of
reads. The memory's own figures on the job's 64 copy-0 bursts (AXI monitor): AR to first R at
least the latency set, and longer for bursts that waited behind earlier ones on R; ``RREADY``
never low. With the limit of ``K`` codewords alone the rate would fall to about
``892 / (38 + L)`` bytes per cycle, 8.7 at ``L`` = 64 (an estimate; not measured with this
memory). The same with no reset between two jobs, the memory's latency raised from 2 to 128
cycles after the first (``DecPerfLatRiseTest``): the second job 15.53 input bytes per cycle,
read busy 97.1%, worst latency 46 cycles; ``EncPerfLatRiseTest`` (two encode jobs, the same
latencies): the second job 15.95 bytes per cycle. And the other way (a local test, not in the
suite): a job at 128 cycles, then two at 2: the second and third 15.03 and 15.00 input bytes
per cycle, worst latency 41 each, ``LAT`` 2 after each (the first burst of the second job is a
direct sample).
In the same run of the bench: ``EncPerfTest`` 15.95 and
``EncPerfLat128Test`` 15.95 bytes per cycle, ``DecPerfGf10Test`` and ``DecPerfGf10Lat128Test``
(RS(528,514)) 16.0 input bytes per cycle, ``CombinePerfTest`` 5.18 output bytes per cycle.

B tracking. Per channel, a FIFO holds every arbitrated burst or marker in order, and a FIFO holds
the B responses (``BID`` = channel; the B responses of one ID come in order). ``BREADY`` is high
after reset. One entry completes a cycle, round robin over the channels. The last burst of a
command pulses ``wrdone`` with the worst BRESP of its bursts, in command order per channel.

Failed jobs. A job slot counts as failed in the write engine while ``jobstat.failed`` is high
for it, and from the cycle after one of its data or status bursts answered SLVERR or DECERR
(``err`` of the B tracking, before the command's ``wrdone``) until the queue manager's
``failed`` of the slot falls; completion entries never mark a slot. The same pulse goes to the
queue manager on ``wrdone``'s error fields (``err``, ``err_chan``, ``err_slot``, ``err_resp``),
which fails the job there in the same cycle: ``jobstat.failed`` rises in the next, and the read
engine, the read pacing (the slot's count held at zero) and the packer cut the job as after a
read error, so the stream that the cut channel drains ends. While the command's slot is
failed (data and status channels), the channel issues no further burst. A burst already queued
for the AW arbiter when the failure is seen still goes; the channel does not wait for it, since
the arbiter may hold it back behind writes outstanding whose W beats are the failed command's
own unwritten beats (a data burst is issued ahead of its data under the packer's promise).
Issued beats not yet written, and those of the queued burst not yet written, are written as
zero beats; the queued burst's beats already written stay in the buffer, and beats written
beyond those of the issued and queued bursts are taken back from it. The stream is drained up to
its last beat. If the command's last burst was not issued, a marker closes the command in the
tracker, and ``wrdone`` follows the B responses of its issued bursts. Completion commands are
never cut: the queue manager writes a failed job's completion after clearing its failed state.

RAM parity
----------

(Architecture, "RAM parity".) The unit owns four RAMs, each an ``ers_ram_1r1w`` with byte
parity: the reorder buffer (``par_ram_e`` 0) and the burst buffers of the data, status and
completion channels (1, 2, 3). The wrappers generate the parity and flag each failing byte of a
word read (``rd_perr``); the unit decides when a word is used, what happens to it and what it
reports on ``perr`` (one entry per RAM, in that order, registered pulses: ``addr`` is the RAM's
word address, ``job`` and ``slot`` the job to fail).

Reorder buffer. A word is used when it is read from the RAM into its stream's output FIFO: a
beat read there is always delivered, and nothing reads the RAM otherwise. The wrapper's byte
flags are ORed as the word enters the output FIFO, and the flag travels with the beat to the
consumer as ``perr`` of its ``ers_rddata_if`` (data, RRESP and the rest of the beat are passed
on unchanged). A dummy entry reads no word and is never flagged. The report (``perr[0]``)
pulses in the cycle after the word's read data, that is in the cycle the beat is offered to the
consumer at the earliest (read in cycle 1 after its R handshake, report in cycle 3), with the
word address (slot x 16 + beat) and the beat's job slot; ``job`` = 1 on the bitmap and the
copies, whose job the queue manager fails, and 0 on the descriptor stream, whose descriptor
the queue manager completes itself from the flagged beat. The read engine does not cut the job
itself (as it does after an error beat): the cut follows the queue manager's ``jobstat.failed``,
and until then the job's bursts are read as usual.

Burst buffers. A word is used when the W engine reads it for W: the beat read from the buffer
is checked as it enters the W output FIFO (the channel ORs its buffer's byte flags, the W engine
takes the flag of the channel it read) and a failing beat enters the FIFO, and so leaves on W,
with WSTRB = 0: a failing beat never reaches memory with strobes, whatever the queue manager
does. The beat keeps its place in its burst, so the burst stays whole. The report (``perr[1 + c]``
for channel ``c``) pulses in the cycle after the beat enters the FIFO, at the latest in the
cycle of its W handshake, with the buffer word address and the burst's job slot; ``job`` = 1 on
the data and status channels. The queue manager then fails the job, and its later bursts go out
with WSTRB = 0 (Failed jobs, above). A beat of a job that has already failed is checked and
reported too (it is read for W; its strobes are zero anyway).

Completion channel: a completion entry belongs to no job (``job`` = 0). Its write counts as
failed as one answered SLVERR: the W engine ORs the flags of the beats of each completion burst
(one burst per entry) and hands the result to the B tracking with the burst's last beat, into a
FIFO of one bit per completion burst in W order (``AXI_MAX_WR`` deep); W follows AW order, so
the completion channel's B responses (``BID`` = 2) come in the same order, and each takes its
bit: a burst with a failing beat is answered at least SLVERR (DECERR stays DECERR). Once a beat
of a completion burst has failed, its later beats leave with WSTRB = 0 too: the entry's phase
bit is in its last bytes, so an entry lands whole or without its phase bit, which leaves it not
owned by software (at 32 bits beats before the failing one may land; at 128 and 256 bits the
entry is one beat). The entry's
``wrdone`` then carries that response, and the queue manager (``ers_qm_cpl``, which reads
``wrdone.resp[1]``) takes it as a failed entry write and enters the queue's CQ error state. The
bit is written in the cycle the last beat enters the W FIFO, before that beat's W handshake, so
it is there when its B arrives (the bound checker asserts it).

Bypass. When a channel's buffer is empty, the W engine takes the beat that the channel writes in
this cycle straight from the writer (``wr_now``, ``wr_word``) into its bypass register; the
copy written into the RAM is never read (the read pointer steps over it). Such a beat is not
read from the RAM and is not checked. Only the data channel's beats take this path: its bursts
are queued on the packer's promise, ahead of their beats. The status and completion channels
queue a burst only once its beats are written (up to 128 bits their commands are 16-byte
aligned, so no closing beat follows; at 256 bits a status command's closing beat is written
once its bytes are in, before the burst that holds it is decided), and the cut of a failed job
keeps the written beats of a burst queued for the AW arbiter (Failed jobs, above), so their
beats are always read from the RAM; the bound checker asserts that no other channel bypasses. An injection into the data channel's buffer
(``PAR_INJ``) therefore fails only the injected beats that are read from the RAM: a beat
written into an empty buffer while the W engine waits for it is sent from the bypass, good, and
not reported. With W back-pressured (the W FIFO full), every beat is read from the RAM.

Cost and timing. On each read path the check adds the OR of the wrapper's byte flags (19 at the
enterprise reorder buffer, 18 at a burst buffer; 5 each at boot) behind the wrapper's XOR trees,
beside the read data: into one extra bit of each output FIFO entry (reorder buffer), and through
the W engine's 3:1 channel pick into the strobe clear (an AND per WSTRB bit, merged with the
clear of a failed job's burst). The flag is not registered on its own: it enters the same
register (output FIFO, W FIFO) as the beat, so beat and flag stay aligned and no latency is
added. The report registers, the word addresses kept with the beat in flight, the completion
accumulator and its one-bit FIFO are the rest.

Measured with ``make synth CONFIG=enterprise UNIT=ers_dm`` (before placement, slow corner),
on the design before the checks were acted on (the wrappers' flags unused) and after: worst
setup slack +191.3 ps before, +139.5 ps after, both on the path from the merge input's context
(``enc_in.ctx``) through the packer's promise to the data channel's queued burst, which the
parity logic does not touch (the difference is the synthesis's); no parity path is among the
20 worst (all above +369 ps: read engine paths from ``jobstat.failed``). Cells 81,583 before,
86,433 after; area 12,966.2 um^2 before, 13,564.8 after (+4.6%). Most of the difference is
storage that the synthesis had removed while the flags were unused: the stored parity bits of
the flop-built status and completion burst buffers (16 and 4 words x 18 bits), their
generation and read multiplexers (status channel 17,448 to 20,251 cells, completion channel
6,815 to 8,234); the macro-built reorder buffer and data channel grow by 122 and 175 cells,
the write engine's own logic by 317. Hold at the fast corner is unchanged (-42.5 ps at the data
burst buffer's macro write address).

Run with these changes: ``make lint``, ``make elab``; ``top_boot_traffic`` (all 11 tests
pass), ``top_enterprise_traffic`` with ``--test "Dec.*Single|Enc.*Single"`` (2 pass),
``top_boot_errors`` with ``--test "Err|Write|Burst"`` (10 pass; ``DiscardReadErrorTest``,
which the expression also selects, fails on a monitor register read at 0x3700, the counter
area, answered SLVERR: outside this unit); ``top_enterprise_perf`` with ``--test "EncPerfTest$|DecPerfTest$"`` (2
pass: ``EncPerfTest`` 15.95 bytes per cycle; ``DecPerfTest`` 15.44 input bytes per cycle, read
busy 96.5%, 38 cycles isolated and 37 to 39 for the 64 codewords). No test of the parity reactions is part of the
benches yet (the injection register ``PAR_INJ`` was not in the design); the paths above were
exercised by a directed check outside the repository, in the boot configuration, that forced
the injection broadcast: the reorder buffer's descriptor and data beats (reports, ``job``, the
``perr`` flags delivered), a status-record beat and a completion-entry beat (WSTRB = 0, the
report, the entry's ``wrdone`` SLVERR and the queue's CQ error state), and data beats with W
back-pressured (WSTRB = 0, the destination beats left unwritten, one report each).

Synthesized on its own (``make synth UNIT=ers_dm``), the unit's interface ports take the
interfaces' default parameters (Area in both configurations, below), and ``ers_perr_if``'s is
one entry: the unit then drives the reorder buffer's entry only and leaves the burst buffers'
report registers out (their strobe clears and the completion channel's response stay). In the
top level ``perr`` has the four entries; any other width is refused at elaboration.

Pipeline, latency and throughput
--------------------------------

By construction (cycles; a figure counts from the cycle of the named handshake):

* R handshake to the consumer's beat: 3 (RAM write, RAM read, output FIFO).
* Read command at its FIFO head to its first AR: 2.
* Merge input beat (``enc_in`` or ``dec_in``) handshake in cycle ``c`` to the W handshake of
  the output beat it completes, with the command loaded, the channel's buffer empty and AW and
  W ready: ``c+3``. The packer's stage 1 register holds the chunk in ``c+1``, where stage 2
  offers the beat and the channel takes it, handing it to the W engine's bypass register
  (``c+2``); the W output FIFO drives W in ``c+3``.
* The codeword's burst is decided in the cycle of its promise (the handshake of its first
  beat, ``c0``) and granted in ``c0+1``. When the W order list is empty the W engine takes it
  in that cycle, reading a beat written then (the bypass); its AW is in the skid buffer in
  ``c0+2`` and its W may follow the AW handshake from ``c0+3``. So a first beat that shares its
  bus beat with the previous codeword's end (written in ``c0+1``) is on W in ``c0+3``, and AW is
  not on the path.
* RS(255,239) at ``P = 16``, aligned destination: the first output beat needs the first row
  (15 bytes: one pad lane) and one byte of the second, which comes a cycle later, so the
  codeword's first row at the merge in ``c0`` gives its first W handshake in ``c0+4``. In a long
  job most codewords start inside a bus beat, which the first row completes: ``c0+3``.
* Rates: one AR, one R, one AW and one W beat per cycle; GF(2^8) output 16 bytes per cycle at
  P = 16 (GF(2^10): ``DW/8`` bytes per cycle out of ``P*10/8`` per beat).

Measured at the top level (bench ``top_enterprise_perf``, no backpressure, the bench's memory
answering reads in two cycles), with ``K`` = 3.5 and the Chien search's decision scan:
``DecPerfTest`` (RS(255,239)): 38 cycles from an isolated codeword's last data R handshake to
the W handshake of its first byte, 37 to 39 for the codewords of a 64-codeword job (the worst
one cycle above the isolated one), 15.06 input bytes per cycle with AXI read busy 94.1%;
``EncPerfTest`` 15.95 bytes per cycle; ``DecPerfGf10Test`` (RS(528,514)) 16.0 input bytes per
cycle; ``CombinePerfTest`` (three reads) 5.18 output bytes per cycle.

With the pipeline before the decision scan the same bench gave, with ``K`` = 4: 48 cycles
isolated, 47 to 49 for the 64 codewords, 14.65 input bytes per cycle and 91.6% read busy, encode
15.95, RS(528,514) 16.0, combine 5.17; and with the design before the exact count (approximate
beat count with a 64-cycle idle clear, status bursts granted round robin, every burst through the
W order list, a data burst minimum of eight beats): 48, 48 to 51, 14.66 and 91.6%, 15.92, 15.98
and 5.06. Of the three cycles between the isolated and the worst codeword then, the W order list
and the data channel's burst minimum (above) gave one each; the remaining cycle comes from the
pipeline before the write port (the decision or the syndrome input a cycle later on a few
codewords, such as those that end on a bus beat boundary).

No testbench of the data mover alone is part of the project: the unit is tested at the top
level, where the throughput and latency targets are measured. The error paths (read errors in
mid-burst and on a combine job's last copy, write errors, jobs cut by a queue abort) run in the
top-level error bench of both configurations, which checks the whole memory image against the
reference model; it passes (queue manager chapter, "Tests run").

Resources
---------

RAMs (all ``ers_ram_1r1w``): the reorder buffer (above); the data channel's burst buffer
32 x (``AXI_DW + AXI_DW/8``), the status channel's 16 x (8 x at 256 bits), the completion
channel's 4 x. The output FIFOs (five x three beats), the burst lists, the trackers and the
command FIFOs are flops. In synthesis (Architecture, RAMs and macros) the enterprise reorder
buffer is 2 banks x 3 tiles of 128 x 64 register-file macros and the data channel's burst buffer
four 32 x 46 macros; the others, and every boot RAM, are flops. At the wide set (words with
their byte parity) the reorder buffer is 256 x 291 bits, 2 banks x 5 tiles of 128 x 64 (10
macros), the data channel's burst buffer 32 x 324, 8 tiles of 32 x 46 (8 macros); the status
channel's buffer (8 x 324, 2,592 bits) and the completion channel's (4 x 324) are flops.

Synthesis of the unit alone (``make synth UNIT=ers_dm``, enterprise, before placement, the SDC's
input delays on the unit's ports), before the length cut of the next section: 81,882 cells, 12,971
um^2; worst setup slack +94.6 ps at the slow corner, on the path from ``jobstat.failed`` through
the data channel's cut state, the W engine's choice of the next burst (the W order list's head or
the burst granted in this cycle) and its buffer read to the channel's read pointer (+231.1 ps on
that path before the W order list skip, +175.8 ps worst then, on the old pacing count); the
pacing's paths are not among the 20 worst (above +366 ps). Hold at the fast corner before
placement: -42.5 ps at the data burst buffer's macro write address, the same as before these
changes (layout repairs hold).

Wide configuration
------------------

The unit is the same RTL at ``AXI_DW`` = 256 and ``P`` = 32 (``rtl/cfg/wide.f``); every width,
count and shift follows from the two parameters, and the two choices below that differ from the
narrower sets are generate conditions on ``AXI_DW``, so enterprise and boot elaborate the logic
they had. The figures at the wide set:

* Read engine. 32-byte beats: a 4 KB page is 128 beats (a 7-bit page beat index in
  ``ers_dm_burst``), a 16-beat burst 512 bytes, a burst's command bytes 10 bits, the descriptor
  queue's lengths 9 bits (a fetch of four descriptors is four beats). The reorder buffer is 16
  slots of 16 beats of 258 bits; the stream caps are those of 16 slots (copy 0 11, the others 2).
* Byte packer. 32 lanes, a five-level lane shift; a beat's chunk is 256 bits in GF(2^8) and 320
  in GF(2^10), 41 bytes with the bits left over; the accumulator holds 72 bytes, the byte shift
  has five levels. A GF(2^10) beat carries 40 bytes, more than the bus's 32, so the packer takes
  four beats in five cycles and W carries 32 bytes a cycle; each codeword still ends on a byte
  boundary.
* Status-record gatherer. Four records a beat. The record array starts 16-byte aligned, so at
  byte 0 or 16 of a beat (Status-record gatherer, above).
* Write engine. The data channel's burst buffer is 32 beats of 288 bits (two bursts). The status
  channel's is 8 beats, and its bursts at most 8 beats: 16 words of 324 bits (with byte parity)
  would exceed the RAM wrapper's 4,096 flip-flop bits and take 8 register-file macros for 16
  words, while one record per codeword (a beat of records per four codewords) never needs more.
  A completion entry (16 bytes, 16-byte aligned) is one beat. B tracking is unchanged.
* Write port. An RS(255,239) codeword is 7.97 R beats and 8.22 W beats (7.97 of data, 0.25 of
  its record), so W caps a decode job at 31.0 input bytes a cycle, against R's 32.
* Read pacing. The allowance's cap is 8,192 bytes (``CAP_LAT`` 256 cycles, ``LAT x 32``), which
  ``PACE_STATUS.ALLOW`` (16 bits) holds; counts, sum and limits are 15 bits (``K`` part up to 6.75 x
  1,279 bytes and the n-k part's bound of 47 beats, plus the cap and one burst).
* Parameter checks: ``AXI_DW`` 32 to 256 and a power of two (``ers_dm``), the packer's ``P`` a
  power of two of at least 4, ``MAX_RD`` 4 to 64, ``MAX_WR`` 1 to 16, every interface's width
  equal to the unit's, and the pacing's count width; none refuses the wide set, and an
  ``AXI_DW`` above 256 is refused.

``K`` at 256 bits. The ``K`` part of the limit covers the bytes between a copy-0 grant and their W
beats that are not in memory (reorder buffer, decode pipeline, write port): about the rate times
some 50 to 60 cycles, twice the bytes of the 128-bit set in about the same cycles. ``K`` = 3.5 would
hold RS(255,239) near 17 input bytes a cycle at ``L`` = 2 (892 + 64 bytes over about 57 cycles).
Measured with ``top_wide_perf`` (``DecPerfTest``, ``DecPerfLat64Test``, ``DecPerfLat128Test``:
RS(255,239), 64 codewords, at most 8 errors each, the test memory's fixed read latency ``L``,
measured allowance, each test from reset), on the design of the wide configuration as merged with
this unit:

=====  =======  =============  =========  ============  ============  ========  =========
``K``  memory   input B/cycle  read busy  latency (64)  latency (64)  isolated  LAT,
       latency  (>= 28)        (>= 85%)   worst, cyc    median, cyc   codeword  ALLOW
=====  =======  =============  =========  ============  ============  ========  =========
7      2        31.63          98.8%      46            44            36        2, 64
7      64       31.51          98.5%      48            42            36        64, 2048
7      128      28.14          87.9%      49            41            36        128, 4096
6.5    2        31.39          98.1%      42            41            36        2, 64
6.5    64       31.26          97.7%      44            42            36        64, 2048
6.5    128      27.99          87.5%      46            41            36        128, 4096
=====  =======  =============  =========  ============  ============  ========  =========

The latency of a long job's codewords grows by one cycle every four codewords: at the wide set the
write port is the narrow one (an RS(255,239) codeword is 7.97 R beats and 8.22 W beats, its record a
quarter beat), so what the limit lets R run ahead of W queues at the write port until the count
reaches the limit (at ``L`` = 2 from the 32nd codeword on; at 128 cycles, whose limit carries the
allowance's 4,096 bytes, the job ends first). The rate at 128 cycles is set by the job's start: the
first bursts are granted under the limit of ``K`` codewords alone (the allowance is 0 until the
first latency sample), four bursts of 512 bytes at ``K`` = 7, and R then idles until the first
sample, ``L`` cycles after the first AR, has raised the limit (580 cycles against 510 of R beats). A
``K`` of 6 would grant three bursts there, 16 cycles more of idle R, below 28 bytes a cycle. ``K`` =
6.5 (``PACE_KX4`` = 26) is the wide set's: the lowest ``K`` whose limit holds four bursts before the
first sample (6.5 x 255 = 1,657 bytes, above 3 x 512), so the start at 128 cycles is that of ``K`` =
7, with less room for the queue at the write port. Neither meets every target at 128 cycles: ``K`` =
7 misses the latency by a cycle (49), ``K`` = 6.5 the rate by 0.01 byte a cycle (27.99: 583 cycles
against 580). What remains is the start, about 70 cycles of idle R before the first sample raises
the limit; an allowance that does not start from zero after reset (the cap, or ``PACE_CTRL``'s
bytes, until the first sample) would remove it. That is a change of the specification's reset value
and was not made.

A third value, ``K`` = 6.75 (``PACE_KX4`` = 27, the limit in quarters of a codeword), is the one
committed: ``make test`` (``top_wide_perf``) measured RS(255,239) at 31.45, 31.32 and 28.04 input
bytes a cycle at ``L`` = 2, 64 and 128 (read busy 98.3, 97.9 and 87.6%), worst latency of the
64 codewords 44, 46 and 48 cycles, 37 isolated: every target met. RS(255,223) with 16 errors
(``DecPerf223Test``) then fell to 27.38 bytes a cycle (28.38 at ``K`` = 7): its codewords spend
16 more cycles in the solver, so a limit in codewords alone holds fewer of them in flight. The
limit's n-k part (above) gives such a job 16 beats (512 bytes) more at 256 bits; RS(255,239) and
every code of n-k at most 16 keep the same limit.

Reads outstanding. A copy-0 slot is held from its grant to the read of its last beat for the
consumer, about ``L + 18`` cycles (AR skid, ``L``, 16 R beats, one RAM read) while the consumer
takes a beat a cycle. R at full rate needs ``(L + 18) / 16`` slots: 1.3 at ``L`` = 2, 5.1 at 64 and
9.1 at 128; the target of 28 input bytes a cycle (R 87.5% busy) needs 1.1, 4.5 and 8.0. Copy 0's
cap of 11 covers R at full rate up to ``L`` = 158 cycles and 28 bytes a cycle up to 183. At ``L``
= 128 the pacing limit (1,785 + 4,096 bytes of RS(255,239), 11.5 bursts, of which about 40
cycles' worth are past the reorder buffer) and the cap are of the same size. So 16 reads
outstanding cover the decode target at 2, 64 and 128 cycles; beyond about 160 cycles the reads
outstanding set the rate (11 x 512 bytes over ``L + 18`` cycles). A three-copy combine job uses
copy 0 and copies 1 and 2 with 2 slots each (its rate is set by the reorder buffer's one read a
cycle: 32 input bytes, 10.7 output bytes a cycle at most).

Synthesis at the wide set (run with ``K`` = 7; 6.5 changes one constant factor of the pacing's ``K``
part): ``make synth CONFIG=wide UNIT=ers_dm_flat`` (stock OpenROAD flow,
ASAP7, before placement, the SDC's input delays on the unit's ports). ``ers_dm_flat`` is the unit
with the signals of its interfaces as plain ports, the interfaces instantiated inside it with the
unit's parameters as in the top level; ``make synth CONFIG=wide UNIT=ers_dm`` stops at
elaboration (its interface ports take the interfaces' enterprise defaults, which the unit's checks
refuse at 256 bits). Worst setup slack at the slow corner +26.5 ps, on the path from
``jobstat.failed`` (an input port with 600 ps of input delay) through the data channel's cut
state and its buffer write (``go``) to the W engine's bypass choice and read (``rd_go``) and the
channel's read pointer; the write and read enables each drive the eight macros of the data burst
buffer and are not buffered before placement (305 ps and 184 ps of the path). The byte packer's
worst paths have +240 ps and more. Hold at the fast corner: -30.7 ps at the data burst buffer's
macro write address (-42.5 ps at the enterprise set), left to the layout's hold repair as there.
129,155 cells and 20,345.8 um^2, RAM macros 10 x ``fakeregfile_128x64`` and 8 x
``fakeregfile_32x46``. By kept module (the module's own cells, without its kept submodules;
modules below 5,000 cells are flattened into their parents, the merge and the gatherer into the
top):

=========================================================  ========  ============
module                                                     cells     area, um^2
=========================================================  ========  ============
read engine (``u_rd``: queues, generators, scheduler)      15,882    2,236.5
reorder buffer (``u_rob``: lists, read-out, output FIFOs)  24,186    3,312.7
reorder buffer RAM (10 macros)                             2,739     3,123.5
write engine (``u_wr``: AW arbiter, W engine, B tracking)  10,851    1,485.6
data channel (``u_data``)                                  8,119     931.2
data channel burst buffer RAM (8 macros)                   2,318     994.3
status channel (``u_status``), its buffer in flops         24,504    3,206.0
completion channel (``u_cpl``), its buffer in flops        16,825    2,145.9
byte packer                                                16,663    1,932.7
read pacing                                                4,017     541.0
``ers_dm`` itself, the merge and the gatherer              3,051     436.3
=========================================================  ========  ============

Measured at the wide set. The wide top level ran with this unit, on the configuration's other units
as merged at the time (``K`` = 7): ``top_wide_main`` ``DecSingleTest``, ``EncSingleTest`` and
``Burst4kTest`` pass; in ``top_wide_perf`` the decode figures above, ``DecPerfGf10Test``
(RS(528,514)) 32.0 input bytes a cycle with R busy 100%, ``CombinePerfTest`` 10.14 output bytes a
cycle, and ``EncPerfTest`` 28.38 bytes a cycle, below the wide set's 30: the encoder's stream
carries an RS(255,239) codeword in 9 beats at ``P`` = 32 (8 of message, one of parity), which the
merge and the byte packer take at a beat a cycle (575 cycles of W for the 64 codewords' 510 W beats,
255 bytes in 9 cycles at most: 28.3). The unit alone was run by a directed check outside the
repository (``ers_dm_flat`` at the wide set in Verilator, cocotbext-axi ``AxiRam``, ``ers_dm_chk``
and the common cells' checkers bound), once without and once with random pauses on AW, W, B, AR and
R: a copy-0 command of 1,500 bytes and a bitmap command of 3,000 bytes at unaligned addresses across
4 KB (bursts of at most 16 beats cut at the page, every beat's data, ``last`` and ``rddone``), then
four jobs through the merge and the byte packer to unaligned destinations across 4 KB (one and seven
RS(255,239) codewords, three RS(528,514) codewords in GF(2^10), an encode job of two codewords),
seven records at byte 16 of a beat (a closing beat), a completion entry at byte 16: the memory image
and the bytes around each range, the AW bursts inside their pages, one ``wrdone`` per command,
``PACE_STATUS`` reading ``LAT`` 33 and ``ALLOW`` 1,056 (33 x 32). All passed.

Area in both configurations
---------------------------

The flow's unit synthesis, ``make synth CONFIG=boot UNIT=ers_dm``, stops at elaboration: a unit
synthesized on its own has its interface ports as top-level ports, and these take the
interfaces' default parameters (those of the enterprise set: 128-bit read and write data, 16
lanes, ``T_MAX`` = 16, 8 profiles), which the unit's parameter checks reject against the boot
parameters. ``make synth CONFIG=enterprise UNIT=ers_dm`` runs (its parameters are the
defaults). The breakdown below is therefore that of a generic Yosys run on the unit as
instantiated in the top level (``read_slang`` of ``rtl/cfg/<config>.f`` with the flow's options
and ``ERS_ASAP7``, ``hierarchy -top ers_dm$ers_top.u_dm``, the processes converted as in ``make
elab``, ``synth -noabc``, ``dfflibmap`` and ``abc`` with the ASAP7 RVT slow-corner libraries,
``stat``), every instance kept as a module of its own. Its cell counts are not the flow's (the
flow flattens modules below 5,000 cells and its ABC script differs), but they show where the
cells are; the same run flattened (``synth -flatten``) gives the unit's total.

Boot, cells per block (generic Yosys run above, hierarchy kept):

=================================================  ========  ========
block                                              before    after
=================================================  ========  ========
reorder buffer RAM (64 x 34, flops)                9,797     9,821
reorder buffer: lists, read-out, output FIFOs      4,086     4,074
read command FIFO, descriptor stream (8 deep)      3,516     2,674
read command FIFOs, four data streams (4 deep)     6,876     6,536
burst generators (five)                            3,369     3,036
read engine: order list, scheduler, AR             1,826     1,822
data channel burst buffer (32 x 36, flops)         5,234     5,234
data channel: command FIFO, writer, issuer         2,865     2,716
status channel burst buffer (16 x 36, flops)       2,634     2,635
status channel: command FIFO, writer, issuer       2,619     2,457
completion channel burst buffer (4 x 36, flops)    696       696
completion channel: command FIFO, writer           2,210     1,415
B tracking                                         904       904
write engine: AW arbiter, W order list, W engine   2,217     2,217
byte packer                                        1,381     1,381
output merge                                       203       203
status gatherer                                    118       118
``ers_dm`` itself (read pacing)                    1,146     1,146
total, hierarchy kept                              51,697    49,085
total, flattened                                   50,760    48,334
=================================================  ========  ========

The flow's synthesis of the whole boot top (the synthesis step of ``make synth CONFIG=boot``,
hierarchy kept per unit; its timing was not run) gives the unit as laid out: 56,742 cells,
7,819.5 um^2 after the cut, against 59,307 cells, 8,202.6 um^2 before it (measured on the design
before the read pacing's register ports, whose data mover differs only by those unused ports).

What was cut (both configurations): the command lengths. Every command of the engine is below
2^27 bytes (Commands, Writer, above), yet the command FIFOs held the interface's 32 length bits
and every burst generator and write channel counted bytes and beats in 32 and 31 bits, with
adders of that width. The read queues and the data and status channels now keep 27 bits, the
descriptor queue 8 and the completion channel the bits of its one burst; the beat counters
follow (``CL_W - log2(DW/8) + 1`` bits). The ports, the AXI traffic and the timing of every
handshake are unchanged; the paths only get shorter.

Enterprise, the flow's unit synthesis (``make synth CONFIG=enterprise UNIT=ers_dm``, before
placement, its summary's units), run on the design before and after the cut:

=================================  ================  ================
unit                               before            after
=================================  ================  ================
read engine (``u_rd``)             32,435            30,573
write engine (``u_wr``)            38,150            36,763
byte packer                        7,675             7,773
``ers_dm`` itself (read pacing)    3,377             3,377
status gatherer                    261               261
output merge                       16                16
total                              81,914            78,763
area                               12,973.4 um^2     12,516.6 um^2
worst setup slack, slow corner     +94.6 ps          +152.9 ps
hold, fast corner                  -42.5 ps          -42.1 ps
=================================  ================  ================

Before, the worst setup path ran from ``jobstat.failed`` to the data channel's read pointer;
after, it runs from the merge input's context (``enc_in.ctx``) through the packer's promise to
the data channel's queued burst. The hold figure is at the data burst buffer's macro write
address, left to the layout's hold repair as before. The packer's RTL is unchanged (its
difference is the synthesis's). The RAM macros are the same (six 128 x 64, four 32 x 46).

What stays, and why: the reorder buffer is four slots of 16 beats, one per read outstanding
(``AXI_MAX_RD`` = 4, bursts of up to 16 beats), 2,176 bits, below the wrapper's 4,096-bit limit
for macros, so flops. The command FIFOs are as deep as the commands that can be outstanding, so
that a read command is never refused (Commands, above), and their addresses are 64 bits wide
(the ring bases and ``ADDR_EXT`` set address bits 63:32 and 63:40). The burst buffers' depths
(two bursts on the data channel, one on the status channel) and the three-beat output FIFOs were
left as they are: they set how long the W port can serve the other channels, and the read
latency cover of every stream, and no boot rate is measured that would show the effect of a
smaller one.

Run after the cut: ``make lint``, ``make elab``, and the benches ``top_boot_regs``,
``top_boot_traffic``, ``top_boot_errors``, ``top_enterprise_perf`` and
``top_enterprise_traffic`` (62 passed, and ``top_boot_errors.AbortSolverTest``, the known
failure), with the bound checker and its new length property. ``top_enterprise_perf`` gave the
figures of the Pipeline section unchanged (``DecPerfTest`` 15.06 input bytes per cycle, read busy
94.1%, 38 cycles isolated and 37 to 39 for the 64 codewords; ``EncPerfTest`` 15.95;
``DecPerfGf10Test`` 16.0; ``CombinePerfTest`` 5.18). Not run: the enterprise error bench, the
decode and monitor benches, ``make coverage``, ``make mutants``.

Checkers
--------

``dv/sva/ers_dm_chk.sv``, bound into every ``ers_dm`` by ``ers_dm_bind.sv``:

* No real burst of a data stream is allocated for a job slot marked by a read error beat.
* Reads outstanding within ``AXI_MAX_RD``, each covered by an allocated slot. A slot is allocated
  only when free and released only when allocated. No list entry goes beyond its cap. Every R
  beat finds an unfilled burst entry of its stream (never a dummy), and RLAST falls on the entry's
  last beat. Every RID is a stream. A dummy fills without an R beat. RREADY stays high. A read
  command is never refused (``rdcmd.valid`` implies ``rdcmd.ready``), and its length fits the
  bits its queue keeps (below 2^27 bytes on a data stream, at most four descriptors on the
  descriptor stream).
* Writes outstanding within ``AXI_MAX_WR`` and agreeing with the engine's credit counter. No W
  burst starts before its AW. A status burst is never granted while a data burst can go. The
  burst buffers never over- or underflow. The data channel never takes a byte that was not
  promised, and the promised count never overflows. Each channel's issue lag stays in its range.
  The internal byte streams carry full beats but the last.
* Read pacing. The checker keeps the specification's count itself, without the engine's
  pipeline: per slot, the command bytes of each copy-0 burst granted, less the strobed bytes of
  each data W beat at the port, matched to its slot through its own list of the bursts in W
  order (pushed as the W order list is), never below zero, cleared by the slot's copy-0 read
  command, zero while failed. Hold bound: a copy-0 burst held by the pacing's count is released
  at most three cycles (the engine's lag) after the data bytes written on W have brought this
  exact count below the limit in use, which the checker forms as the ``K`` part of the job's
  limit plus the allowance that the unit reports on ``pace_allow`` (the lower of this cycle's and
  the previous cycle's, since the engine forms its limit one cycle after the allowance changes);
  so a hold lasts only as long as the W channel takes to write the bytes above the limit. A
  fall of the allowance restarts the bound's measure (the engine then holds to the lower limit,
  as it should, though the count was below the one before). It
  fails if a data W beat is not counted, is counted for another slot or for fewer bytes, if the
  count rises without a grant, or if the engine's limit is below ``K`` codewords plus the
  allowance it reports. The allowance never exceeds its cap. The bursts of each copy-0 command
  count exactly its length (the sum of their command bytes equals ``rdcmd.len``).
* Parity. A W beat whose burst-buffer word failed its check leaves with WSTRB = 0 (a model of
  the W FIFO's flags). At most one burst-buffer report per cycle. Every B of the completion
  channel finds its burst's parity bit. Only data-channel beats take the bypass. The reorder
  buffer's ``perr`` flag is part of each read stream's payload for ``ers_chk_vr``.
* The merge inputs' valid lanes are contiguous. Every internal valid/ready stream passes
  ``ers_chk_vr``, and every arbiter passes ``ers_chk_onehot``.

Known limitations
-----------------

* The read-ahead allowance follows the latest copy-0 burst whose first beat came after an idle
  R cycle, lowered by any later burst that took less and raised by the wait of a burst while R
  is idle; while R is saturated it can fall but not rise, and a memory whose latency varies from
  burst to burst is followed burst by burst, with no averaging, so the allowance varies with
  it; a memory that queues the engine's own reads inside itself, with R idle between bursts,
  counts that queueing as latency. Its cap
  (``AXI_MAX_RD`` bursts) is above copy 0's list cap (11 bursts of 16 at the enterprise set), so
  at read latencies beyond what 11 bursts cover the reads outstanding, not the allowance, set
  the rate; only 2, 64 and 128 cycles were measured (above). A fixed allowance
  (``PACE_CTRL.FIXED``, set by ``RegsPaceTest`` and ``ReadsAheadFixedTest``) above the one
  needed lets the data queue inside the engine, which lengthens the latency of a long job's
  codewords.
* A job's copy-0 reads wait for the packer's announcement of the job, which comes once the job
  two ahead of it has been packed; many short jobs in a row are read with up to two jobs ahead
  of the packer only.
* A status burst granted in a cycle when no data burst could go is still written ahead of the
  data bursts granted after it; each status beat (two records at 128 bits) can so delay the
  next codeword's first beat by a cycle when the codeword buffer releases the codewords back to
  back.
* A W port saturated by other jobs' encode data delays a decode job's status records, and so
  its completion, until that traffic pauses (Status records drain, above).
* With the R channel stopped, copy-0 reads stop at the pacing limit (``K`` codewords plus the
  allowance, and at most one burst more), so the reorder buffer does not fill with one job's reads:
  ``top_enterprise_errors.ReadsOutstandingTest``, which stops R under a three-copy RS(255,239)
  combine job and expects ``AXI_MAX_RD`` = 16 bursts outstanding, saw 10 (4 of copy 0, 2 each
  of copies 1 and 2 and of the bitmap); it passed with the approximate count, whose 64-cycle
  idle clear lifted the hold while R was stopped. Sixteen need 10 copy-0 bursts of 256 bytes,
  so a limit above nine of them (2304 bytes): more than 9 codewords of RS(255,239). The test
  now runs RS(1023,991) in the enterprise configuration, whose limit (4476 bytes) exceeds the
  16 bursts; the boot test keeps its shipped profile and passes (one slot per stream).
  ``ReadsAheadFixedTest`` runs the shipped profile with a fixed allowance at the cap and sees
  ``AXI_MAX_RD`` bursts outstanding in both configurations.
* A data command whose stream ends short (the failed job's codewords were discarded before its
  failure is known) writes its remaining beats with zero strobes until ``jobstat.failed`` rises.
* A data-channel beat handed to W from the bypass (written into an empty burst buffer in the
  cycle the W engine takes it) is not read from the RAM and so not checked (RAM parity, above):
  a parity injection into the data burst buffer gives a report only for the injected beats
  that are read from the RAM, which depends on the W channel's timing.
* Boot (4 slots) allows one burst per read stream, so a single stream's read rate depends on
  the memory latency.
* At the wide set the write port is narrower than R for decode jobs (records), so the pacing
  limit, not the pipeline, sets the latency of a long job's later codewords (Wide configuration,
  ``K`` at 256 bits); the rate at a 128-cycle memory latency depends on the bursts granted
  before the first latency sample after reset. The setup slack of the unit at the wide set,
  +26.5 ps before placement, is thin; its worst path runs through the unbuffered enables of the
  data burst buffer's eight macros.
* ``make synth UNIT=ers_dm`` runs at the enterprise set only; the wide figures come from
  ``UNIT=ers_dm_flat``.
