Test plan
=========

What is verified, how, and what is not yet. The tests and the reference model are written from
the specification (the architecture, memory formats and register map chapters and the shared
packages), never from the RTL. Expected values come from the model, which is itself
cross-checked against reedsolo and galois.ReedSolomon.

Method
------

* pyuvm on cocotb 2 with Verilator; ``dv/run.py`` finds every ``bench.py`` and runs each bench
  in its own process with ``+verilator+rand+reset+2`` (random initial state) and fixed seeds.
* Top-level bench ``dv/top/bench.py``: ``ers_top`` is built once per shipped configuration
  (``rtl/cfg/enterprise.f``, ``rtl/cfg/boot.f``) and that build runs as several benches, one
  after another (the ``build`` key of ``dv/run.py``): ``top_<cfg>_regs`` (register tests, run
  first), ``top_<cfg>_traffic`` (jobs through the engine) and ``top_enterprise_perf`` (the
  targets table's figures). ``--only top_boot`` runs every bench of the boot build, ``--only
  top_boot_regs`` the register tests alone. ``top_static`` runs the checks that need no
  engine (cocotb needs an HDL top level: a common cell carries them).
* Each bench is one simulation: a failing concurrent assertion stops Verilator at once
  (``$stop``), and the bench's remaining tests are reported failed without a message of their
  own; the first failure in the log is the one to read.
* A test's figures (``perf_enc.json``, ``perf_dec.json`` and the others named below) are written
  to the build folder; the simulator runs in the bench's source folder, so no test writes a
  file there.
* Every top-level test starts from random state, drives both resets, and runs under a cycle
  watchdog that fails the test with a list of what is still outstanding.
* A test that needs a unit not yet listed in ``rtl/ers.f`` fails at once and names the unit
  (a check that cannot run fails).

Environment (``dv/env``)
------------------------

==================  ============================================================================
component           function
==================  ============================================================================
clocks              core_clk and reg_clk at any period and phase; both resets together, held
                    for cycles of the slower clock; the bus models of a test are created only
                    once the design is held in reset, so a burst left open by a test that
                    failed earlier in the same simulation never reaches them
memory              cocotbext-axi AxiRam on ``m_axi_*`` over a 2 MB random background; random
                    stalls on every channel (AR/AW/W ready low, R/B valid gaps: random read and
                    write latency and backpressure); SLVERR/DECERR scheduled per address range
                    and beat count; reset with ``core_rst_n``; a fixed read latency
                    (``set_read_latency(L)``, L >= 2): AxiRam's read process replaced by a
                    pipelined one that takes every AR at once and answers each burst, in AR
                    order, with its first R handshake L core cycles after its AR handshake at
                    the earliest (exactly L with RREADY high and no R stall), its beats and the
                    next due burst's back to back; error injection and R stalls kept
AXI monitor         every AR, R, AW, W, B handshake with its core cycle; the byte range of
                    every R and W beat; outstanding bursts; RVALID-without-RREADY cycles
register agent      cocotbext-axi AxiLiteMaster on reg_clk: reads and writes with their
                    response, byte strobes, pipelined batches
register map        ``sw/ers_regs.h`` parsed for every offset and field; reset value and access
                    type of every register per configuration
software driver     bring-up, profile set-up and STATE polling, queue set-up (zeroed CQ),
                    submission (descriptors in the ring, one SQ_TAIL doorbell), completion
                    ring consumption by phase bit with CQ_HEAD doorbells
scoreboard          expected image of the whole memory; per completion: every destination
                    byte, every status record, every completion field (tag, status, queue,
                    SQ head range, codewords, symbols, uncorrectables, error detail, phase,
                    reserved bits); at the end the whole memory, so any missing, extra or stray
                    write fails
end-of-test checks  every job completed once and in submission order per queue, no entry beyond
                    the software head, SQ_HEAD = tail, CQ_TAIL = head, STATUS.IDLE, no AXI burst
                    open, no AXI ordering error seen by the monitor
reference model     ``dv/model/top_model.py``: formats, packing, profiles, encoding and the
                    errors-and-erasures decision of the specification (erasure overflow, degree
                    failure, root count in the valid positions, Forney values), queues, phase,
                    completion contents, WRR share
==================  ============================================================================

Protocol checkers (``dv/sva``), bound to ``ers_top`` in every top-level test:

* ``ers_chk_axi4``: valid/ready and payload known; every channel stable until ready; INCR,
  full width, at most 16 beats, no 4 KB crossing, LOCK 0, CACHE 0011 and PROT 000 on every
  burst; ARID < 5 (read streams), AWID < 3 (write channels); outstanding bursts at most
  ``AXI_MAX_RD`` / ``AXI_MAX_WR``; WLAST on the last beat of its AW (W ahead of AW allowed);
  RLAST on the right beat; R and B only for outstanding IDs, B only after the last W beat.
* ``ers_chk_axil``: known values, stability on all five channels, one response per request (B
  only after an accepted AW and W, R only after an accepted AR), responses OKAY or SLVERR.
* ``ers_if_bind``: ``ers_chk_vr`` (valid and ready known, payload known while valid, valid and
  payload held until ready) in every instance of every valid/ready interface, and
  ``ers_chk_regbus`` (ack only for a held request, one cycle, request dropped after it) in
  every register-bus instance.
* ``ers_common_bind``: ``ers_chk_credit`` in every instance of the credit counter
  ``ers_credit`` (the user's take only while ``avail``, give only while units are held or with a
  take; count at most ``MAX``, ``avail`` exactly ``count < MAX``, count steps by take minus
  give, zero with ``avail`` after reset), wherever a unit uses the cell.
* ``ers_chk_parity`` (RAM parity, next release), on the collected parity error reports of
  ``ers_top`` and the injection broadcast: a report of RAM ``r`` only after an injection with
  ``COUNT`` > 0 was loaded for ``r`` since the core reset (a sticky flag per RAM: a miscount of
  injected writes is not found, a report without any injection is), and never a job report
  from the RAMs the specification gives none (write burst buffer of the completion channel,
  descriptor prefetch, trace RAM). Every top-level test without an injection so shows that no
  RAM reports an error of its own.
* Units' own checkers (``ers_<unit>_chk.sv`` with ``ers_<unit>_bind.sv``) join the build when
  the unit is in ``rtl/ers.f``.

Tests
-----

===========================  =====  =============================================================
test (``dv/tests``)          cfg    what it covers
===========================  =====  =============================================================
test_regs_global             both   reset value of every global register, CONFIG0/1 from the
                                    parameters; RO ignores writes (OKAY), RW writable bits only,
                                    W1C not set by writing ones; interrupt outputs low with every
                                    enable set; SLVERR on unmapped addresses (global holes, past
                                    the last queue and profile, unused block offsets,
                                    0x4000-0x7FFF; the monitor ranges while the monitor is not
                                    built) with no side effect; pipelined writes, reads,
                                    mixed reads and writes, an SLVERR inside a pipelined burst
test_regs_strobes            both   byte and half-word writes as a processor issues them (AWADDR
                                    = first byte, WSTRB = bytes)
test_regs_aw_w_order         both   AW before W and W before AW by 1 to 20 cycles; a read while a
                                    write waits for its other half; W first to an unmapped
                                    address (SLVERR) and as a byte store (AWADDR bits 1:0 set)
test_regs_w1c_strobes        both   W1C status bits (ERR_CAUSE, IRQ_STATUS) written with ones:
                                    WSTRB without byte 0 clears nothing, with byte 0 clears
test_regs_clock_ratio        both   ten clock settings: core faster (5x, 1.67x, 1.5x), equal in
                                    phase, inverted and skewed, core slower (0.71x, 0.25x,
                                    0.15x); after reset: reads, SCRATCH patterns, pipelined
                                    mixed accesses with SLVERR, interrupt outputs
test_regs_irq_crossing       both   six of those clock settings: irq_error through the crossing
                                    (bad profile commit), high with the enable, low when the
                                    enable is cleared, high again, low after the W1C; irq_cq
                                    and irq_halt low
test_regs_queue              both   reset value and access type of every queue register of every
                                    queue; ring sizes below 2 refused (SLVERR, no effect);
                                    doorbells: a value below the ring size taken, one at or
                                    above it refused, a size write clears the ring's pointers;
                                    CTRL enable, no writable bits besides; SLVERR
test_regs_profile            both   shipped profile values, STATE COMPUTING then VALID after
                                    reset, never locked; other profiles zero and INVALID; STATE
                                    RO, COMMIT reads 0; fields writable (invalid profile, or in
                                    boot profile 1 restored and recommitted)
test_regs_irq_events         both   commit of k > n (answered OKAY): STATE INVALID,
                                    ERR_CAUSE.PROF_BAD and IRQ_STATUS.ERROR set; irq_error =
                                    status AND enable; each W1C bit cleared on its own, writes
                                    of 0 change nothing
test_regs_pace               both   PACE_CTRL and PACE_STATUS (cap AXI_MAX_RD x 16 x AXI_DW/8
                                    from CONFIG1): both 0 after reset and after both resets that
                                    follow jobs; PACE_CTRL writable bits only; FIXED = 1 with
                                    BYTES of 0, 1, below, at, just above and far above the cap:
                                    ALLOW = min(BYTES, cap), LAT unchanged; FIXED = 0 with BYTES
                                    set: the measured allowance. Single-codeword decode jobs one
                                    after another with the test memory's fixed read latency (32
                                    copy-0 bursts a phase, each checked on the bus at that
                                    latency): at the latency of half the cap's allowance (128
                                    cycles enterprise, 32 boot) and at the cap's, AXI_MAX_RD x
                                    16 (256, 64), LAT = L; at a slower memory (320, 80) ALLOW
                                    the cap and LAT the cap's latency (the data mover chapter's
                                    measured latency); always ALLOW = min(cap, LAT x
                                    AXI_DW/8); a phase with FIXED = 1 keeps ALLOW at BYTES
                                    under traffic
test_regs_parity             both   RAM parity registers: PAR_CAPTURE, PAR_INJ, ERR_CAUSE and
                                    PAR_ERR[r] (and the counter area to 0x37FF) zero after
                                    reset; PAR_CAPTURE ignores writes; PAR_INJ reads back RAM,
                                    ALL and COUNT, ARM and unused bits 0; a write of
                                    ERR_CAUSE.PARITY does not set it. Through the trace RAM
                                    (encode jobs, trace on): PAR_INJ without ARM, for RAM 15, or
                                    cancelled by COUNT 0 fails no entry; COUNT 2 fails the first
                                    two entries written (PERR on read, the others without),
                                    ERR_CAUSE = PARITY alone, IRQ_STATUS.ERROR and irq_error,
                                    PAR_CAPTURE = RAM 8 and the address of the first entry read
                                    (entry 1 before entry 0), PAR_ERR[8] = 2, the other
                                    counters 0; the clear of ERR_CAUSE.PARITY clears
                                    PAR_CAPTURE.VALID; a one-shot ALL fails the next entry,
                                    captured with its index
test_regs_reg_reset          both   reg_rst alone (4 cycles; also 3, 5, 8, 16) after an odd and
                                    an even count of accesses, the last MON_CTRL = 1 or a SCRATCH
                                    write: the first read after it (ARVALID 2, 3 or 40 edges
                                    after the release; also with core_clk 0.71x and 0.25x)
                                    answers SCRATCH's value, the next ones their own data,
                                    MON_SNAP_COUNT +1 per snapshot; a snapshot
                                    and a read in flight at the reset dropped (snapshot at most
                                    once); a reg_rst between two decode jobs keeps the engine's
                                    state
test_regs_reset_dropped      both   reg_rst alone (the minimum hold) aimed at an access in
                                    flight: a SCRATCH write of a new value, MON_CTRL = 1 or a
                                    VERSION read, reg_rst_n falling at each reg_clk and each
                                    core_clk edge from its request handshake to past its round
                                    trip (ten cycles of each clock), with core_clk 5x, 1.67x,
                                    0.71x and 0.25x reg_clk; then a read of ID or SCRATCH or a
                                    SCRATCH write (VALID after the second edge with reg_rst_n
                                    high): no answer on the port for a dropped access, BVALID and
                                    RVALID low and the READYs high in the reset, the next access
                                    answered with its own data, SCRATCH the old or the written
                                    value, MON_SNAP_COUNT up by at most one; counts the writes
                                    and snapshots that took effect without their B (the dropped
                                    answer), at least one of each per clock setting; a decode job
                                    through the sweep and one after it complete
test_desc_checks             both   bad opcode (0, 5, 15), count 0, combine with 0 or 1 copies,
                                    profile past the table (boot) or INVALID (enterprise):
                                    error status, zero counts, no AXI error detail, no data
                                    moved (no AR or AW on the job's buffers); interleaved
                                    valid jobs complete normally; ERR_CAUSE.JOB and
                                    IRQ_STATUS.ERROR set, then cleared
test_enc_single              both   profile 0 (RS(255,239); boot RS(255,247)) encode, one codeword
                                    per job: random messages, all-zero, all-ones, a single
                                    non-zero symbol at the first and at the last message
                                    position; random alignment; rings of 8 (wrap, phase);
                                    codewords from the model, parity checked against reedsolo
                                    and galois
test_enc_jobs                both   encode jobs of 64 codewords (aligned; source 1 / destination
                                    15; random offsets) and of 1, 3, 17 codewords at odd
                                    offsets, back to back, random stalls on every AXI channel
                                    (25 %), address extension 0x3C3C3C on every AR and AW
test_enc_dec_mix             both   encode and decode jobs of 1, 4 and 16 codewords alternating
                                    in one queue, submitted at once, with stalls: the output
                                    merge keeps dispatch order across encoder and decoder
test_gf10_jobs               both   profile 1 (RS(528,514); boot RS(528,520)), 10-bit packing:
                                    encode jobs of 1 and 8 codewords, decode jobs of 1
                                    codeword (t errors, both ends) and 8 (0..t, one t+1), odd
                                    offsets, stalls
test_dec_single              both   profile 0 (RS(255,239); boot RS(255,247)), one codeword per
                                    job: 0..t errors at random positions; first symbol, last
                                    symbol, both, t errors with both; t+1 errors (uncorrectable
                                    unless the model finds a miscorrection within the radius;
                                    data unmodified, record and completion say so); random
                                    source and destination alignment
test_dec_jobs                both   jobs of 64, 64, 64, 1, 5, 17 codewords back to back, 0..t
                                    errors per codeword and about 1 in 16 with t+1, aligned and
                                    odd source/destination offsets, random stalls on every AXI
                                    channel (25 % of cycles, runs of up to 6)
test_multi_queue             both   every queue, weights 1..4 (boot 1 and 3), jobs per queue in
                                    proportion, submitted with the engine disabled: exactly one
                                    completion per job in order per queue; in the window where
                                    every queue has work, the dispatch order (first data read of
                                    each job) gives each queue its WRR share within one round
test_queue_ops_mix           wide   every queue (weights 1..3) with an encode, a decode, a bitmap
                                    decode (2v+e = n-k and n-k+1 among its codewords), a
                                    three-copy and a two-copy combine job in random order, even
                                    queues GF(2^8) profile 0, odd queues GF(2^10) profile 1;
                                    random offsets and stalls, submitted with the engine off
test_reset_traffic           both   both resets in the middle of three 32-codeword jobs with
                                    stalls; bring-up on fresh rings and two clean jobs with
                                    every check
test_mem_read_latency        ent.   the test memory's fixed read latency at 2, 64 and 128 cycles:
                                    a four-codeword decode job each; every read burst's AR to
                                    first R at least L cycles and exactly L for one, more than
                                    one burst outstanding at once; at 64 with R stalls, an
                                    SLVERR on a copy-0 burst given once and reported in the
                                    job's completion, the job behind it correct
test_enc_perf                ent.   64-codeword RS(255,239) encode job, no stalls, memory read
                                    latency 2 (``EncPerfTest``) and 128 (``EncPerfLat128Test``):
                                    codeword bytes written / cycles from the first to the last
                                    data W handshake; also the cycles from the first data R to
                                    the first data W and the W beats with partial strobes;
                                    figures printed and written to ``perf_enc.json`` and
                                    ``perf_enc_lat128.json``; a missed target fails (after the
                                    figures are written); wrong data fails
test_dec_perf                ent.   64-codeword RS(255,239) job, at most 8 errors per codeword, no
                                    stalls, at memory read latencies 2 (``DecPerfTest``), 64
                                    (``DecPerfLat64Test``) and 128 (``DecPerfLat128Test``),
                                    measured the same way at each: input bytes per cycle and
                                    AXI read busy over the first to last data R handshake,
                                    latency from each codeword's last data R to its first W byte
                                    (minimum, median, maximum), and of an isolated codeword; the
                                    memory latency seen on the copy-0 bursts (must be the one
                                    set) and PACE_STATUS reported; figures printed and written to
                                    ``perf_dec.json``, ``perf_dec_lat64.json`` and
                                    ``perf_dec_lat128.json``; a missed target fails (after the
                                    figures are written); wrong data fails
test_dec_perf_lat_rise       ent.   two 64-codeword RS(255,239) decode jobs (at most 8 errors a
                                    codeword), memory read latency 2 then, with no reset, 128:
                                    each job >= 14 input B/cycle, read busy >= 85 %, latency
                                    <= 48 cycles worst of 64, measured as test_dec_perf
test_enc_perf_lat_rise       ent.   two 64-codeword RS(255,239) encode jobs at memory read
                                    latency 2 then, with no reset, 128: each job >= 15 B/cycle
                                    written, measured as test_enc_perf
test_dec_perf_lat_cover      ent.   the 64-codeword RS(255,239) decode job of test_dec_perf at
                                    memory read latency 192 (``DecPerfLat192Test``), which
                                    AXI_MAX_RD bursts of 16 beats cover: the same targets,
                                    figures written to ``perf_dec_lat192.json``; a miss fails
test_dec_erasures            both   bitmap erasures with random errors (2v+e up to n-k), 2v+e =
                                    n-k and n-k+1, erasures at the first and last transmitted
                                    symbols and on correct symbols, e = n-k, overflow (e = n-k+1
                                    up to every symbol), a 32-codeword job, GF(2^10)
test_dec_puncture            both   punctured, shortened, fcr != 0 profiles through the
                                    registers: encode without the last p parity symbols, decode
                                    with punctured parity as erasures plus errors and bitmap
                                    erasures at n-k and n-k+1, overflow, a root in the shortened
                                    region (reason 3), combine on these profiles
test_dec_puncture_one_beat   both   punctured codes of one beat (n = P): the placeholders in the
                                    first beat of every codeword of a job flagged as erasures
test_dec_combine             both   two- and three-copy combine: outvoted symbol, two copies
                                    agreeing on a wrong symbol, three-way disagreement and two-
                                    copy disagreement as erasures, with and without a bitmap,
                                    different copy alignments, GF(2^10), read bursts returned out
                                    of order between IDs
test_dec_combine_strict      both   descriptor flag strict: the same disagreement patterns as a
                                    strict and a majority three-copy job (GF(2^8) and GF(2^10),
                                    with and without a bitmap): outvoted symbols (in copy 0 and
                                    in another copy) and two copies agreeing on a wrong symbol
                                    as erasures only when strict, the majority symbol written
                                    back; strict overflow, strict 2v+e = n-k and n-k+1, strict
                                    correction of t+1 symbols the majority gets wrong, erasure
                                    count saturating at 63, common errors; two-copy jobs under
                                    both votes; one-codeword jobs back to back; decode, bitmap
                                    decode and encode jobs with the flag set (ignored); jobs on
                                    four queues (two in boot), reads out of order; records,
                                    data, completions and the monitor's decision counters
                                    (ERASURES included)
test_gf10_profiles           both   shipped GF(2^10) profile with erasures; random GF(2^10)
                                    profiles with odd n-k, shortened, punctured, random fcr;
                                    encode and decode
test_dec_paired_solvers      both   n-k = 2*T_MAX: 24 back-to-back t-error codewords with W
                                    stalls up to 150 cycles; erasure-overflow and full-length
                                    codewords alternating, released in order
test_dec_solver_bank         wide   n-k = 2*T_MAX (RS(255,223)): 64 back-to-back codewords of
                                    exactly t errors at memory read latency 2 while the W
                                    channel is stalled by a fixed pattern (250 cycles free, 120
                                    stalled); byte for byte; fails unless some 2 x N_SLOTS
                                    consecutive codewords arrive less than (n-k)/(N_SOLVERS-1)
                                    cycles apart on average (every solver busy) and WVALID
                                    waits on WREADY for 100 cycles or more
test_random_profiles         both   random field, n, k, fcr, p over the legal range with the
                                    edges k = 1, n-k = 2, n = 2^m-1 with p = n-k-1; encode and
                                    bitmap decode jobs; out-of-order reads
test_dec_short_codewords     both   random profiles of one beat (n <= P), up to three beats, and
                                    n-k = 2*T_MAX in up to three beats: long bitmap decode jobs
                                    mixing no errata, errors, erasures, 2v+e+p = n-k, n-k+1 and
                                    overflow back to back; one-codeword bitmap jobs back to back;
                                    encode of one-beat messages; three-copy combine
test_dec_perf_gf10           ent.   RS(528,514) decode rate over 64 codewords with at most 7
                                    errors (target >= 12 input B/cycle), at memory read latency
                                    2 (``DecPerfGf10Test``) and 128 (``DecPerfGf10Lat128Test``);
                                    a miss fails
test_combine_perf            ent.   three-read combine-and-decode rate of RS(255,239) over 64
                                    codewords (target >= 4.5 output B/cycle: codeword bytes
                                    written / cycles from the first data R to the last data W
                                    handshake); a miss fails
test_dec_perf_223            wide   RS(255,223) in profile 2, 64 codewords of 16 errors each back
                                    to back, memory read latency 2: input B/cycle over the
                                    first to last data R handshake (target >= 28), read busy,
                                    latencies; a miss fails
test_err_read                both   SLVERR/DECERR on copy-0, bitmap and encode source reads:
                                    read-error status with stream and response, zero counts,
                                    other jobs correct
test_err_write               both   SLVERR/DECERR on data and status-record writes: write-error
                                    status after the B responses, other jobs correct
test_err_write_hang          both   SLVERR/DECERR on the second data burst or the first record
                                    burst of 10-codeword decode and encode jobs (reads 2 cycles
                                    after AR, B 2 after WLAST): one write-error completion within
                                    a round budget, no copy-0 AR after the error's B, the entry
                                    after every B and R of the job; the other queue's job correct
test_err_write_kinds         both   SLVERR/DECERR in mid-job on 10-codeword jobs of the kinds
                                    that read more than copy 0 (combine of three copies, decode
                                    with a bitmap, rebuild) and of decode jobs whose last data
                                    burst, or two data bursts, fail; B 2 and 30 cycles after
                                    WLAST: one write-error completion within a round budget, no
                                    read after the error's B, the entry after every B and R of the
                                    job; the other queue's job correct
test_err_status_bypass       both   SLVERR on the first data burst of 2-codeword decode jobs, B
                                    20 to 40 cycles after WLAST, so that a record burst waits
                                    for AW at the error: one write-error completion a job, no
                                    byte wrong, the data mover's checker silent (status beats
                                    never bypass their buffer)
test_err_desc                both   SLVERR/DECERR on descriptor fetches: the descriptor accepted
                                    and completed in ring order with tag 0, no data moved
test_err_mid_burst           both   a read error in mid-burst: the codeword finished with dummy
                                    beats, jobs behind it correct
test_err_combine_last        both   SLVERR on the third copy's last burst of a combine job
                                    (corner case of the requirements)
test_err_stream_drain        both   read error in an early burst of copy 0 of a bitmap decode
                                    job and of a random copy of a three-copy combine job of
                                    one-beat codewords, and on the first bitmap beat of a bitmap
                                    job with its copy-0 bursts outstanding: the other streams
                                    still open; an error on the first bitmap beat of a job queued
                                    behind one still framed (W stalled)
test_err_cpl_write           both   a completion entry's own write error: Q_STATUS.CQ_ERROR,
                                    ERR_CAUSE.JOB, queue held disabled until cleared
test_err_random              both   random SLVERR/DECERR on every read stream and write channel,
                                    random aborts, all opcodes, several queues; one completion
                                    per accepted descriptor in order; whole memory image
test_abort_inflight          both   queue abort with traffic in flight: fetch stops, every
                                    accepted descriptor completes once in order, abort done, the
                                    other queue unaffected
test_abort_prefetch          both   abort of prefetched, never-dispatched jobs; re-enable after
                                    abort done
test_abort_cq_full           both   abort with a full CQ: nothing dropped, abort done after
                                    software consumes
test_abort_solver            both   queue abort while a codeword sits in a solver, the other
                                    solver busy with another queue's codeword (corner case of the
                                    requirements)
test_abort_solver_halt       both   queue abort while a codeword sits in a solver (corner case
                                    of the requirements): the abort aimed at the first codeword
                                    after an idle engine, its solver cycles from its traced
                                    decision and the specification's latencies; no byte of a
                                    codeword decided after the abort written, aborted jobs in
                                    order, the other queue's job correct, re-enable. Abort while
                                    halt-on-failure holds the aborted job's codeword: halt kept,
                                    no ABORT_DONE until the resume, the held codeword not written
test_discard_abort           both   abort of a 64-codeword decode job once its codeword 22 (boot
                                    2) is written and 24 (boot 4) read, a job behind it, other
                                    queues' decode and encode jobs ahead and behind, halt armed:
                                    the split of the aborted jobs' codewords from the copy-0
                                    bytes delivered and the trace (decided prefix with the
                                    model's decisions, then discarded with reason DISCARDED; a
                                    decision traced after the ABORT entry discarded, one before
                                    it decided), then exact: every counter, every trace entry,
                                    completions, nothing of a discarded codeword written, no
                                    halt on one
test_discard_read_error      both   the same with SLVERR on the copy-0 beat in the middle of
                                    codeword 30 (boot 6): split bounded by the error beat,
                                    decisions after the job's AXI_ERROR entry discarded, the
                                    AXI_ERROR entry, the read-error completion, the job behind
                                    it exact
test_prof_rewrite            both   profile rewrite with its jobs in flight: SLVERR,
                                    ERR_CAUSE.PROF_LOCKED, old values used, the write taken after
                                    (corner case of the requirements)
test_prof_wait               both   a job on a computing profile waits without blocking the
                                    dispatch of another queue
test_reg_core_reset          both   core-domain reset during a register access in flight: the
                                    access completes, the port works after
test_ring_wrap               both   SQ and CQ rings wrapping several times, prefetch across the
                                    wrap, phase bit
test_doorbell_race           both   doorbells landing while the engine fetches, repeated
                                    doorbells, CQ head doorbells during completions
test_cq_credit               both   CQ full handled by credit: exactly CQ size - 1 entries land,
                                    the rest wait, none lost
test_queue_interleave        both   per-queue completion order with jobs of several queues
                                    interleaved
test_burst_4k                both   bursts at 4 KB boundaries from unaligned addresses: no burst
                                    over 16 beats or across 4 KB
test_reads_outstanding       both   AXI_MAX_RD read bursts outstanding at once (16 enterprise, 4
                                    boot), never more
test_reads_ahead_fixed       both   the same at the shipped profile (RS(255,239) enterprise,
                                    RS(255,247) boot) with PACE_CTRL.FIXED = 1 and BYTES = the
                                    cap: AXI_MAX_RD read bursts outstanding, never more, and
                                    PACE_STATUS.ALLOW = the cap with R stopped
test_desc_check_order        both   descriptor-check failures completing in their queue's order
test_rbd_desc_checks         both   rebuild descriptors refused at dispatch (next release):
                                    n_list + p > n-k (unpunctured, n-k+1 and 63; punctured
                                    profile, n-k-p+1 and n-k), odd list address (n_list 0, 1,
                                    n-k; n-k-p punctured), bitmap flag and copies ignored:
                                    BAD_LIST, zero counts and error detail, no data moved;
                                    count 0 and a bad profile rank first; opcode 5 still bad;
                                    JOB_DISPATCHED in the trace with encode 0 and status 9;
                                    interleaved decode jobs complete in order; ERR_CAUSE.JOB
test_regs_byte_lanes         both   each single-byte strobe on every read/write register of the
                                    global range, the first and last queue and a profile: only
                                    the strobed byte taken, refused merged values (doorbell not
                                    below the ring size) SLVERR; W1C and enable bits in byte 0
                                    untouched by writes that miss it
test_err_late                both   SLVERR/DECERR late in 3- to 6-codeword jobs of two queues:
                                    last data burst, burst of the last codeword, last status
                                    burst, last beat of copy 0, copy 1 or the bitmap, last
                                    encode burst, with long stalls: outcome from the errors
                                    given, jobs without error exact, whole memory image
test_irq_coalesce            both   completion-interrupt coalescing by count and timeout against
                                    the coalescing model
test_irq_error_halt          both   error causes, IRQ_STATUS, IRQ_ENABLE mask, W1C, irq_error and
                                    irq_halt through the crossing
test_dbg_regs                both   monitor registers and debug window: reset values, access
                                    types, unlisted counter slots, SLVERR holes
test_dbg_counters            both   every counter, the histogram and every trace entry after
                                    random traffic, against the monitor model
test_dbg_snapshot            both   snapshots at random cycles under full-rate traffic: the sum
                                    over the periods equals the model's totals (corner case of
                                    the requirements)
test_dbg_trace_modes         both   trace wrap and stop-when-full, pointer and flags
test_dbg_trace_trigger       both   stop-on-uncorrectable trigger with TRC_POST entries after it
test_dbg_trace_drops         both   drop counting under a burst of trace events
test_dbg_inject              both   error injection at the first and last lanes and beats, by tag
                                    and index, one-shot and every codeword: corrected and counted
test_dbg_inject_stalls       both   error injection with the decode stream back-pressured to the
                                    packer (W stalled in long and short stretches, B in long
                                    ones, R gaps, a fixed read-ahead allowance; STALL_PACK shows
                                    it): every codeword by tag at a middle beat, four rounds of
                                    both fields, each followed by a job of another tag; by index
                                    with ERASE at the last beat of GF(2^10); one-shot by index at
                                    the first beat; codewords whose outcome changes if the
                                    injection is lost, doubled, or on another beat, lane or
                                    codeword; data, records, CW_INJECTED and ARM from the model
test_dbg_halt                both   halt on failure: snapshot of syndromes, modified syndromes,
                                    locators and evaluator against galois; resume with nothing
                                    lost, duplicated or reordered
test_dbg_prof_const          both   profile constants in the debug window, shipped profiles and
                                    a committed random one, against galois; SLVERR holes
test_dbg_stalls              both   stall counters predicted exactly: zero when idle and for an
                                    isolated codeword up to the codeword buffer, STALL_CBUF
                                    against HALT_CYCLES for a halted codeword
test_dbg_perf                ent.   decode rate of test_dec_perf unchanged with every trace event
                                    and counter snapshots running; both runs meet the decode
                                    targets (>= 14 input B/cycle, read busy >= 85 %); a miss
                                    fails
test_dec_job_rate            ent.   job rate of short jobs (a measurement, no target): 256
                                    one-codeword RS(255,239) decode jobs, 32 on each of the eight
                                    queues, 0..t errors, memory read latency 2; input bytes per
                                    cycle and completions per 1,000 cycles from the first data R
                                    to the last completion-entry W handshake (and to the last
                                    data W), written to ``perf_job_rate.json``; every byte,
                                    record and completion checked
static_dbg_model             -      the monitor model's halt snapshot and injection lane map
                                    against galois and reedsolo
static_discard_model         -      the monitor model's rule for a failed job's codewords:
                                    codewords reached from the bytes delivered, the split read
                                    from a trace and each defect of it refused, events, counters
                                    and output areas of a failed job
static_regmap                -      ``sw/ers_regs.h`` against ``ers_reg_pkg`` and ``ers_pkg``:
                                    offsets, values, bits, descriptor / completion / record layout
static_sw_driver             -      ``sw/ers_drv.c`` with gcc ``-fsyntax-only`` (C99, -Wall
                                    -Wextra -Werror -pedantic) and a host build against a register
                                    model: CONFIG decoding, register writes of queue set-up and
                                    submission, descriptor packing and completion / record
                                    unpacking against the model; the read-ahead allowance
                                    calls: PACE_CTRL writes of a fixed and of the measured
                                    allowance, a fixed value past BYTES refused with no write,
                                    the cap from CONFIG1, PACE_STATUS decoded into ALLOW and LAT
static_model                 -      model against reedsolo and galois for every shipped profile
                                    and shortened, fcr != 0 and punctured codes: decoding at
                                    2v+e+p = n-k, one past it, erasure overflow; packing round
                                    trips
===========================  =====  =============================================================

Targets measured (enterprise; the specification's targets table): decode input bytes per
cycle (>= 14), AXI read busy (>= 85 %), latency (<= 48 cycles), encode bytes per cycle
(>= 15), RS(528,514) decode input bytes per cycle (>= 12), three-read combine output bytes
per cycle (>= 4.5). The decode figures of RS(255,239) are measured at memory read latencies of
2, 64 and 128 cycles (Architecture, "Read-ahead allowance"), the encode and RS(528,514) figures
at 2 and 128, the combine and monitor figures with AxiRam's own read process. Every
performance test fails on a missed target.

The targets are kept per configuration in one table (``dv/env/perf.py``, ``TARGETS``); a
performance test run on a configuration without its target fails.

Wide configuration
------------------

The wide build (``rtl/cfg/wide.f``: P = 32, 256-bit AXI, four solvers, eight buffer slots) runs
the cases that cover what the width changes, on three benches of its own (``dv/top/bench.py``:
``WIDE_MAIN_TESTS``, ``WIDE_ERROR_TESTS``, ``WIDE_PERF_TESTS``; the lists and this section name
the same cases), and a fourth, ``top_wide_dbg`` (``WIDE_DBG_TESTS``), for the register and
monitor cases. The other cases of the tests table run in enterprise and boot only, so that CI
stays near half an hour: of the register, monitor, rebuild and RAM parity cases, wide runs
those below, chosen for what the width changes.

=================  ===========================  ==============================================
bench              test                         what the width changes
=================  ===========================  ==============================================
top_wide_main      test_desc_checks             refused descriptors move no data (32-byte
                                                bus words around the buffer)
\                  test_dec_single              decode of one codeword (8 beats), errors at
                                                the first and last symbol: first and last
                                                lanes, random alignment
\                  test_enc_single              encode of one codeword: the P x 2*T_MAX
                                                feed matrix at 32 lanes, every generator row
\                  test_dec_jobs                64-codeword jobs with backpressure and odd
                                                offsets: realignment of 32-byte beats,
                                                status records gathered into 256-bit beats
\                  test_queue_ops_mix           decode, encode and combine over every queue,
                                                both fields interleaved
\                  test_dec_combine             the combiner's vote on 256-bit beats of two
                                                and three copies, reads out of order
\                  test_dec_erasures            erasures up to and past n-k from the bitmap:
                                                32 flags a beat into the erasure unit
\                  test_dec_puncture            punctured and shortened profiles: front pad
                                                (z = (-n) mod 32) and punctured placeholders
                                                in the lane masks
\                  test_dec_short_codewords     one-beat codewords (n <= 32) and up to three
                                                beats: pad, data and punctured lanes in one
                                                beat; solver-bound codewords
\                  test_gf10_jobs               GF(2^10): the gearbox from 256-bit beats to
                                                32 lanes of 10 bits (320 bits), 10-bit
                                                packing on output
\                  test_gf10_profiles           GF(2^10) with erasures, shortening and
                                                puncturing
\                  test_dec_paired_solvers      the solver bank at four: t = 16 codewords and
                                                erasure-overflow codewords (no solver work)
                                                released in order
\                  test_dec_solver_bank         back-to-back t = 16 codewords with every
                                                solver busy and the write channel stalled
\                  test_burst_4k                burst cutting at 256 bits: 16-beat bursts of
                                                512 bytes against 4 KB boundaries
\                  test_rbd_full                rebuild, e = n-k at random, at the n-k
                                                highest and lowest positions (first and last
                                                rows and lanes of 32), e = 0: lists read in
                                                256-bit beats, rows of 32 lanes
\                  test_rbd_fallback            rebuild codewords with errors past the list:
                                                fallback to the solver bank of four
top_wide_errors    test_err_read                SLVERR and DECERR on copy-0, bitmap and
                                                encode source reads
\                  test_err_write               SLVERR and DECERR on data and status-record
                                                write bursts of 256-bit beats
\                  test_err_write_hang          a write error in mid-job: the 10-codeword
                                                job cut at the error response, no read after it
\                  test_err_write_kinds         write errors in mid-job of combine, bitmap
                                                and rebuild jobs, on a last burst and on two
                                                bursts: each job cut at its first error
\                  test_abort_inflight          a queue abort with traffic in flight (jobs
                                                of 16 codewords, so that the pacing limit
                                                at 256 bits holds a job in mid-read)
\                  test_par_rob_data            parity, reorder buffer: a 256-bit data beat
\                  test_par_wbuf_data           parity, write burst buffer, data channel
                                                (256-bit beats)
\                  test_par_wbuf_rec            parity, write burst buffer, records gathered
                                                into 256-bit beats
\                  test_par_cpl_partial         parity, write burst buffer, completion
                                                channel: an entry half a beat, at byte 0 or
                                                16 of its beat, the failing byte in the
                                                entry's half, in the other half (the landed
                                                entry before it) or, with ALL, in both; the
                                                beat leaves with WSTRB = 0, CQ error state,
                                                ``PAR_ERR[3]`` = 1, the bus word unchanged
                                                (J's slot not owned by software, the other
                                                half as before); every completion beat
                                                strobes exactly its entry's 16 bytes
\                  test_par_cbuf                parity, codeword buffer: a row of 32 lanes
                                                (320 bits, 40 parity bits)
\                  test_par_errata              parity, errata store: a row of 32 lanes
\                  test_par_eflags              parity, Chien erasure flags: an entry of
                                                2P+1 = 65 bits over two macros
\                  test_par_prefetch            parity, descriptor prefetch written from one
                                                256-bit beat (no assembly register): one entry
                                                word, tag kept
top_wide_perf      test_mem_read_latency        the test memory's fixed latency at 256 bits
\                  test_dec_perf                RS(255,239) decode: >= 28 input B/cycle, AXI
                                                read busy >= 85 %, latency <= 48 cycles
                                                (isolated and worst of 64), at memory read
                                                latencies 2, 64 and 128
\                  test_dec_perf_223            RS(255,223) with 16 errors a codeword: >= 28
                                                input B/cycle (every solver busy)
\                  test_enc_perf                RS(255,239) encode: >= 30 B/cycle
\                  test_dec_perf_gf10           RS(528,514) decode: >= 24 input B/cycle
\                  test_combine_perf            three-read combine of RS(255,239): >= 9
                                                output B/cycle
\                  test_rbd_perf_223            rebuild of RS(255,223) with 32 erased
                                                positions (every lane of the value array):
                                                >= 28 input B/cycle
top_wide_dbg       test_regs_global             CONFIG0 and CONFIG1 (P 32, four solvers,
                                                eight slots, 32 AXI bytes) and every global
                                                register
\                  test_dbg_regs                the monitor map: INJ_LANES of 32 bits, the
                                                counter slots of T_MAX = 16
\                  test_dbg_prof_const          profile constants of 32 lanes (no hole past
                                                lane 31) and 2*T_MAX+1 coefficients
\                  test_dbg_trace_trigger       the trace trigger and the entries read back
                                                at the wide decision rate
\                  test_dbg_inject              error injection over 32 lanes: lanes 0, 1,
                                                30, 31 and all 32, first and last beats
\                  test_dbg_halt                halt readout at T_MAX = 16: syndromes, errata
                                                syndromes, erasure and error locators and
                                                evaluator against galois; resume and order
                                                with four solvers
=================  ===========================  ==============================================

Targets measured (wide; twice the enterprise rates, the same latency, the architecture
chapter's "Configurations"): the rows of the enterprise targets, measured by the same tests in
the same way, RS(255,223) with 16 errors in each of 64 codewords at 28 input bytes per cycle or
more, and the rebuild of RS(255,223) with 32 erased positions at twice its enterprise target
(14), 28 input bytes per cycle or more.

Last wide run of the performance bench (``make test``, eight cores, the present design with
the injection stage's register stage): RS(255,239) decode 31.39, 31.57 and 31.69 input B/cycle
at memory read latencies 2, 64 and 128, read busy 98.1, 98.7 and 99.0 %, latency worst of 64
44, 46 and 48 cycles (isolated 38 at each). RS(255,223) with 16 errors a codeword 31.39 input
B/cycle. Encode 31.94 B/cycle at latencies 2 and 128. RS(528,514) 32.0 at 2 and 128;
three-read combine 10.13 output B/cycle.

Run of the four wide benches with the register, monitor, rebuild and RAM parity cases above
(``make test`` in ``.ci/run`` on a clean clone, eight cores): top_wide_main 16 of 16,
top_wide_errors 13 of 13, top_wide_dbg 6 of 6 and top_wide_perf 10 of 11 passed. The failing
case, ``top_wide_perf.RbdPerf223Test`` (known failures), measured 18.05 input B/cycle for the
rebuild of RS(255,223) with 32 erased positions against 28 (a read window of 904 cycles for 64
codewords of 8 beats). The erasure unit takes a codeword in ``max(B, ceil(e/2))`` cycles
(erasure unit chapter, "Initiation interval"), 16 for e = 32 against B = 8, and the rebuild path
takes the erasure unit's output.

Formal (``make formal``): SymbiYosys proofs (abc pdr) of the FIFO (depths 1, 3 and 4), the
skid buffer and the round-robin and weighted round-robin arbiters (3 and 4 requesters): count
and flags, order with no loss or duplication (numbered entries), valid and data held while not
taken, one-hot grant to a requester, work conservation, bounded waiting (the weighted arbiter
with constant weights). The same single-expression properties run as concurrent SVA in
Verilator under random stimulus with resets under traffic (``dv/formal/tb_fv.sv``).

The credit counter ``ers_credit`` is proved for ``MAX`` of 1, 3, 4 and 8 (``credit.sby``), under
the user's rules as assumptions (take only while ``avail``, give only while the count is not
zero or with a take): the count never exceeds ``MAX``, ``avail`` equals ``count < MAX``, the
count moves by take minus give from one cycle to the next (compared one bit wider, so that no
wrap passes) and a reset leaves count zero with ``avail`` high. ``tb_fv`` runs the harness at
``MAX`` 3 and 8 with phases that fill and empty the counter, the users' rules applied to random
requests, and with the bound checker ``ers_chk_credit`` (the same properties with the user's
rules as assertions) bound into both instances. A fault planted in a scratch copy of the cell
fails the proof and the Verilator run: ``avail`` as ``count <= MAX`` (``a_avail``), a take with a
give counted as a take (``a_count_step``), a give with a take counted as a give (``a_count_max``,
``a_count_step``), reset to one (``a_reset_state``); the bound checker alone (the cell in a
scratch harness) catches each of them and a take while not ``avail`` or a give while empty.

Counter saturation: the monitor's counters are 32 and 48 bits wide in every shipped
configuration, beyond any simulation's reach, and the specification allows no narrower
configuration. The counter bank ``ers_dbg_cnt`` is proved instead at narrow widths (two
counters of 3+2 and 2+3 bits, increments up to 3, ``dv/formal/dbg_cnt.sby``): every snapshot
equals the saturating sum of its period's increments (exact below the maximum, all ones from the
first overflow on, an increment in the snapshot cycle counted in the next period), and the same
property runs in ``tb_fv`` with periods that saturate. That the shipped widths behave alike
rests on the bank being one parameterized design (the argument is by reasoning, not a run).

Coverage (``make coverage``, after ``make test``): every bench is built with Verilator's line
coverage; the RTL's statement and branch figures come from the merged data through lcov; every
cover point below must name tests that passed in the same run.
``top_static`` is the exception: its carrier cell is never clocked, so it is built without
line coverage.

Mutants (``make mutants``): the thirty planted bugs of ``dv/mutants/mutants.tsv``, each in its
own copy of the repository against the one test case named in its row, in a quick build of the
bench (no line coverage, C++ at -O1; the RTL is the product's with one line changed, assertions
on); a row proved equivalent re-runs its eqy proof instead, and a waived row (at most two)
carries its reason. A build error or a wall-clock time-out is not a kill. Last full run
(``run_mutants.py -j 2``): 27 killed, one proved equivalent by eqy, two waived; 31 minutes on a
shared eight-core machine under load, 51 CPU-minutes with ccache (which saves about 100 of the
170 CPU-seconds of a boot top-level mutant build).

Unit benches
------------

The hardest units have benches of their own (``dv/unit/<unit>/bench.py``), each built in the
enterprise and the boot parameter set (``unit_<unit>_enterprise``, ``unit_<unit>_boot``), with
only the harness's ports public. The shared library ``dv/unit/lib`` holds the cycle engine
(inputs driven at the falling edge, outputs checked to come from registers), valid/ready
sources with random gaps and sinks with random ready, in-order scoreboards, the profile-table
driver and the specification's decision rule (``decision_rule.py``: no erasure overflow, no
degree failure, and the roots of ``sigma`` at the valid positions ``i < n`` that are not
erasures equal to its degree; the reason the first cause in the order overflow, degree
failure, root count), computed term by term from the field tables.

RAM wrappers with parity (``dv/unit/cells``, bench ``unit_cells_ram``, harness ``tb_ram``):
``ers_ram_1r1w`` of 20 x 16 (flip-flops), 70 x 160 (two banks of two 128x64 register-file
tiles) and 130 x 32 (four 32x46 tiles), ``ers_ram_1p`` of 36 x 32 (flip-flops) and 40 x 512 (two
banks of two 256x32 tiles), an ``ers_ram_1r1w`` without parity, and ``ers_ram_par`` alone, all
over the behavioural macro models. Expected values from a model of the wrapper headers and the
architecture chapter ("RAM parity"): a word reads back as written one cycle after its read,
``rd_data`` and ``rd_perr`` hold the last read's word (through the single-port wrapper's writes
too), ``rd_perr`` flags exactly the bytes whose stored bit an injection inverted. No word is
read in the cycle it is written or before it is written.

=========================  ==================================================================
test                       what it covers
=========================  ==================================================================
test_ram_random            random writes and reads in five write/read mixes, every cycle
                           checked: data as written, ``rd_perr`` 0; words written before a
                           reset read back after it
test_ram_inject            one-shot (byte 0 only), ALL (every byte, the last one partial),
                           COUNT = n over back-to-back writes (n random, 2 to 8; byte 0 and
                           ALL), reads between the single-port wrapper's writes not counted,
                           COUNT = 0 cancelling a pending injection, loads for every other
                           RAM number neither arming nor cancelling, a load in the cycle of a
                           write taking effect from the next write (with nothing and with a
                           one-shot ALL pending), the reset clearing a pending injection;
                           every word read back once more at the end
test_ram_no_parity         ``PARITY = 0``: data as written, ``rd_perr`` 0 with injections
                           loaded for its RAM number
test_ram_par_cell          ``ers_ram_par``: the stored word ``{parity, data}`` with each bit
                           the even parity of its byte (computed in the test), inverted for
                           injected writes; ``rd_data`` the data part and ``rd_perr[g]`` the
                           odd parity of byte ``g`` with its stored bit, for random stored
                           words; the injection cases as above
=========================  ==================================================================

The behavioural macro models keep their read output when not read, so the wrappers' hold
register (the word of the last read while the macros are not read) is not exercised: a wrapper
that took the macros' output in every cycle would pass these tests.

Chien search (``dv/unit/csee``, harness ``tb_csee``, ``N_SLOTS`` 4 and 2). Every codeword's
erasure flags go out on ``era_flags`` (the decode stream's beats: lane ``l`` of beat ``b``
position ``n+z-1-b*P-l``, pad lanes not valid, punctured positions flagged, random gaps) before
its solver result, which is offered only after the last flag beat was taken. The flags are
gamma's roots; an erasure overflow flags more than ``n-k`` positions. Checks in every test:

* decision (``ok``, ``reason``, ``n_err``, ``n_era``, context) by the decision rule on
  ``sigma``, the flagged positions and the profile, itself cross-checked with the model's
  ``chien_decision`` on gamma; errata rows exact when ok (the model's errata form), row
  numbers, ``last`` and context for every codeword;
* decisions in codeword order and rows in codeword order, each on its own scoreboard; a decision
  before, between or after its rows is accepted (the order seen is a figure);
* erasure-flag FIFO: a flag beat offered while at most ``N_SLOTS`` codewords hold slots (a
  codeword counted from its first flag beat until its decision and its last row are both
  taken), the beat's own included, must be taken;
* every output from a register; valid/ready protocol of the four interfaces (``ers_chk_vr``).

=========================  ==================================================================
test                       what it covers
=========================  ==================================================================
test_csee_random           random results of every table's profiles with stalls on all four
                           interfaces: decodable words, words past the radius, random roots
                           and polynomials, degree failures, overflows, roots outside the
                           valid positions and on erasures
test_csee_roots            directed roots: first and last valid positions, pad positions
                           (aliased and not), shortened region, the positions the second half
                           of the last pair row aliases for odd ``B``, double roots, a factor
                           without roots, roots on erasures and punctured positions
test_csee_capacity         real words at 2v+e = n-k and n-k+1 on every profile
test_csee_erasures         every erasure count from the punctured count to n-k
test_csee_flags            degree failures and overflows among correctable codewords: reasons
test_csee_short_codes      one-row and two-row codewords (with and without pad), odd ``B``, odd
                           ``B`` with the codeword's top near the field order (RS(240,224),
                           RS(1008,976); boot RS(252,244), RS(1020,1012)), both fields,
                           punctured: directed roots and random words
test_csee_full_rate        isolated codewords: errata row ``b`` at ``b+4`` cycles (the unit
                           chapter) and the decision offered at most ``ceil(B/2)+3`` cycles
                           after the ``in`` handshake; back to back: a codeword every ``B``
                           cycles, rows with no gap, also one-row and two-row codewords
test_csee_dec_order        decision with the rows held (offered within the budget), rows with
                           the decision held, random ready mixes
test_csee_flag_fifo        ``N_SLOTS`` longest codewords' flags (n = 1023) ahead of their
                           results taken back to back, one more then; flags limited to
                           ``N_SLOTS`` codewords under random stalls; flags running ahead
test_csee_reset            reset with codewords in the scan, results waiting, flags of
                           codewords without results (overflows with every position flagged)
                           and a codeword's flags part way: nothing from before the reset
=========================  ==================================================================

The decision latency is the bench's reading of the architecture's budget table: start values
one cycle after the solver result, ``ceil(B/2)`` pair rows, the decision offered two cycles
after the last pair row, so ``ceil(B/2)+3`` cycles from the ``in`` handshake for an idle unit
(RS(255,239), ``B = 16``: result at 23, decision by 34, 11 cycles). The same form is applied to
every profile and to the boot configuration.

Solver bank (``dv/unit/kes``): the result against an independent textbook Berlekamp-Massey
(``kes_ref.py``), and for every result the decision the decision scan would take from it (the
decision rule on the output ``sigma``, the codeword's erasure positions and the profile): a
word with 2v+e <= n-k decided ok with ``n_err = v`` and its roots exactly the error positions;
any other word the decision the same rule takes on the model's solver result; an overflow
``UNC_ERASURE_OVF``; a miscorrection (a word beyond capacity decided ok) corrected by the
result's errata values must be a codeword. Decisions per outcome are a figure of every test.

Rebuild unit (``dv/unit/rbd``, harness ``tb_rbd``, next release), enterprise ``P`` = 16,
``T_MAX`` = 16, ``NL`` = 8 and boot ``P`` = 4, ``T_MAX`` = 4, ``NL`` = 2, on the profile tables
of ``dv/tests/cases/unit_rbd_profiles.json`` (the specification's rebuild targets, punctured,
shortened, both fields, ``fcr`` other than 0). The reference (``rbd_ref.py``) takes a reedsolo
codeword, erases the listed and punctured positions, adds errors where the test asks, and forms
with galois what the syndrome computer sends (syndromes and erasure count, on ``syn``) and what
the erasure unit sends (``Gamma``, errata syndromes ``Q``, on ``in``, a codeword's after its
``syn`` transfer); the expected values are the codeword's own errata (received XOR
transmitted; for ``e = n-k`` with errors, XOR the codeword that reedsolo's erasure decoding
finds), the specification's
reconstruction formula being checked against them. Checks in every test: one ``kes`` transfer
per ``in`` transfer in order (a skip token for a rebuilt codeword, else the payload
unchanged); the rebuilt codeword's rows ascending, exactly those holding a listed or punctured
position (one zero row 0 for ``e = 0``), ``last``, context, values (punctured lanes ignored,
other lanes zero); one decision (``ok``, ``n_err`` 0, ``n_era`` e, ``rbd``, ``unchecked`` at
``e = n-k``, context); one ``jobfail`` pulse (``BAD_LIST``, slot) per bad list before any of the
job's codewords leaves, none otherwise; registered outputs and the valid/ready protocol.

=========================  ==================================================================
test                       what it covers
=========================  ==================================================================
test_rbd_every_e           every e from 1 (or p) to n-k on every profile, positions in the
                           message, parity and punctured regions and at the edges
test_rbd_fallback          e < n-k with one and with several errors: fallback (unchanged, no
                           row, no decision) beside rebuilt codewords of the same job
test_rbd_unchecked         e = n-k, clean and with errors: rebuilt, unchecked
test_rbd_empty             e = 0 (empty list, no puncture): one zero row; errors: fallback
test_rbd_bad_list          entry at or above n, below p, bits 15:10 set, repeated
test_rbd_interleave        decode codewords between rebuild codewords and between jobs
test_rbd_discard           ``ctx.discard`` rebuild codewords pass unchanged
test_rbd_jobs              many jobs back to back, random slots, profiles, lists and outcomes
test_rbd_reset             reset in the middle of traffic, three times
test_rbd_full_rate         decode codewords one per cycle, one register stage
test_rbd_perf              the unit's cycle budget: constants (e+20), in to first row
                           (ceil(e/2)+4), initiation interval (max(ceil(e/2), rows)+1), rows
                           one per cycle, bad list to ``jobfail`` (e+20); reported and checked
=========================  ==================================================================

RAM parity tests
----------------

The next release's RAM parity (Architecture, "RAM parity" and "Errors"; the memory formats
chapter, completion status 8; the register map chapter, ``ERR_CAUSE.PARITY``, ``PAR_CAPTURE``,
``PAR_INJ``, counters ``PAR_ERR[r]``, trace entry word 1 bit 15 ``PERR``), in
``top_<cfg>_traffic``. Each test arms ``PAR_INJ`` with ``COUNT`` 1 at a point where the RAM's
next write is one that a job J of queue 0 reads back and uses: with the RAM idle (the other
queue's earlier jobs finished), or, for the reorder buffer, while the test memory holds back
J's chosen R beat inside its read process after every earlier beat was delivered (the held
beat is the next write; the first R beat after the arm is checked to be it). Traffic that
cannot write into that RAM runs beside J (encode jobs beside the decoder's RAMs and the record
channel); other decode and encode jobs follow once the ports show the failing write (a W beat
without strobes, the descriptor's or the held beat's R handshake) or J has completed. Every
test checks, besides its own case: J's one completion (status PARITY with the RAM in bits
115:112, counts zero, its output bytes each as before or the model's: model
``parity_outcome``), every other job's bytes, records and completion against the model and the
whole memory at the end; ``PAR_ERR[r]`` = 1 and every other RAM's counter 0 (snapshot);
``PAR_CAPTURE`` valid with RAM r; ``ERR_CAUSE.PARITY`` and ``.JOB``, ``IRQ_STATUS.ERROR`` and
``irq_error``; the cause's W1C clears ``PAR_CAPTURE.VALID``, the interrupt's W1C drops
``irq_error``. Jobs are one to six codewords of profile 0, a few seconds of simulation per test
in either configuration, so every case runs in both (b e below): 15 of the tests took 59 s of
simulator wall time in ``top_enterprise_traffic`` (about 2 s each after a 27 s start-up) and
about 125 s in ``top_boot_traffic`` (``dv/run.py --only top_<cfg>_traffic --test Par`` on a
loaded machine, the build not counted). Last run (``make test``): all 16 passed in each
configuration.

=====================  ====  ==================================================================
test                   cfg   what it covers
=====================  ====  ==================================================================
test_par_inj_cancel    b e   ``PAR_INJ`` reads back its last value with ARM 0; an injection
                             loaded and then cancelled (COUNT 0) before any write: jobs through
                             every RAM exact, no counter, capture or cause
test_par_rob_data      b e   reorder buffer, data stream: J's first copy-0 beat fails when
                             delivered; J fails with RAM 0
test_par_rob_desc      b e   reorder buffer, descriptor stream: J's first descriptor beat
                             fails; the descriptor completes as a failed fetch (tag 0) with
                             status PARITY, no data traffic; the queue goes on
test_par_wbuf_data     b e   data write burst buffer: COUNT 255 over J's data beats, WREADY
                             held low at J's first burst so that its later beats are read from
                             the RAM (a bypassed beat is not checked); J fails with RAM 1, a W
                             beat of J without strobes, ``PAR_ERR[1]`` >= 1; the injection
                             cancelled after J, then the other jobs
test_par_wbuf_rec      b e   record write burst buffer: J's first record beat goes out with
                             WSTRB = 0, J fails with RAM 2, encode jobs beside it
test_par_wbuf_cpl      b e   completion write burst buffer, COUNT = an entry's beats: J's
                             entry goes out with WSTRB = 0 (one report a beat) and counts as a
                             failed entry write: CQ_TAIL past it, the ring slot untouched,
                             ``Q_STATUS.CQ_ERROR``, ENABLE held clear, J's data and records
                             exact; software skips it, clears CQ_ERROR, runs on
test_par_cpl_partial   b e   completion write burst buffer, COUNT = 1 up to an entry's beats
                             (boot: the failing beats end at entry byte 3, 7, 11, 15), a
                             finished job's entry before J's: failing beats with WSTRB = 0,
                             CQ error state, ``PAR_ERR[3]`` = COUNT; J's ring slot whole or not
                             owned by software (phase bit), never a current-phase entry with
                             bytes unwritten; its half-beat cases in the wide configuration
                             (Wide configuration, above)
test_par_cbuf          b e   codeword buffer: row 0 of J's first codeword fails at its release
test_par_errata        b e   errata store: row 0 of J's first (correctable) codeword's errata
                             fails at its release
test_par_eflags        b e   Chien erasure flags: J's first flag entry (a bitmap job) fails in
                             the decision scan
test_par_prefetch      b e   descriptor prefetch without ALL: status PARITY, RAM 7, no data
                             traffic; tag kept in enterprise (neither the tag nor the
                             failed-fetch flag is in byte 0 of the entry), 0 in boot (byte 0
                             of the beat-1 array is the tag's low byte)
test_par_prefetch_all  b e   descriptor prefetch with ALL: tag 0
test_par_trace         b e   trace RAM: the entry written after the arm reads back with PERR;
                             one window read makes one report (``PAR_ERR[8]`` = 1), capture
                             address = the entry's index, ``ERR_CAUSE.PARITY`` without JOB, no
                             job affected; the other entries without PERR
test_par_two_rams      b e   codeword buffer and errata store in row 0 of one codeword (read in
                             one release cycle): one completion naming either RAM, both
                             counters 1, the capture the lower RAM (codeword buffer)
test_par_last_cw       b e   reorder buffer in the last codeword of a three-codeword job (the
                             first beat wholly inside it): status PARITY, counts zero
test_par_abort         b e   reorder-buffer error on codeword 2 of a six-codeword job together
                             with a queue abort, twice (beat released at the write's issue, then
                             after its answer): one completion, ABORTED or PARITY (first
                             error); the jobs behind aborted; ``PAR_ERR[0]`` 0 or 1 and 1 for
                             PARITY, capture and cause following it; the pending injection
                             cancelled after ABORT_DONE; the queue runs again
=====================  ====  ==================================================================

Not covered by these tests: an error in the copy-1/2 or bitmap streams of the reorder buffer,
an injection with COUNT above 1 in one job, the capture's address except for the trace RAM
(the other RAMs' word addresses are not visible at the ports), and the rank of errors of two
RAMs reported in one cycle beyond the codeword buffer / errata store pair.

Rebuild path tests
------------------

The next release's erasure-only rebuild (Architecture, "Rebuild path"; the memory formats
chapter: opcode 4, descriptor bits 53:48 ``n_list``, the erasure position list at the bitmap
address, record flags bits 36 ``rebuilt``, 37 ``fallback``, 38 ``unchecked``, completion status
9 ``BAD_LIST``), in ``top_<cfg>_rebuild`` (both configurations, on the configuration's build;
``REBUILD_TESTS`` in ``dv/top/bench.py``) and, for the targets, ``top_enterprise_perf``.

Model. ``RsCode.rebuild`` in ``dv/model/top_model.py`` decides a rebuild codeword from the
received symbols (the lost ones hold whatever memory held) and the job's list, with
``e = n_list + p`` erasures (the punctured positions added): the erasure-only solution (the
values at the e positions from the first e syndromes by Gaussian elimination, independent of
the locator forms of the design) is a codeword exactly when the spare errata syndromes
``Q_0..Q_(n-k-e-1)`` (coefficients e..n-k-1 of ``S(x) Gamma(x)``) are zero, both computed and
compared; then the codeword is rebuilt (that codeword, ``n_errors`` 0, ``n_erasures`` e,
``unchecked`` when e = n-k), cross-checked against reedsolo's erasure-only decoder and
galois' errors-and-erasures decoder; otherwise the errors-and-erasures decision with the same
erasures (``decode``, with its reasons and cross-checks) and flag ``fallback``.
``expect_rebuild_job`` applies the list checks (``list_dispatch_error``: ``n_list + p > n-k``
or an odd address; ``list_entry_errors``: bits 15:10 set, below p, at or above n, repeated):
a bad list gives ``BAD_LIST`` with zero counts and no output (no codeword or record of the job
is written: the rebuild unit reports the bad list before any decision). The unit benches'
model (``dv/model/rs_model.py``) has the specification's reconstruction: per position
``X_j^-1``, ``c_j = X_j^(-(fcr+n-k)) / D_j``, ``D_j = prod_(k != j) (1 + X_k X_j^-1)``, row and
lane, and ``e_j = c_j omega(X_j^-1)`` with the high-order evaluator of the Q's
(``rebuild_constants``, ``rebuild_values``). The monitor model counts ``CW_REBUILT``,
``CW_FALLBACK``, ``CW_UNCHECKED`` (snapshot indices 25 to 27; the register header's indices
when it names them) and puts the record's three flags in ``CW_DECISION`` word 3 bits 6:4.
``test_static_model`` (``top_static``) checks on every shipped and extra profile, e from p to
n-k with no, one and several further errors: rebuilt codewords equal to the transmitted one,
``unchecked`` exactly at e = n-k, fallbacks corrected within 2v+e <= n-k; the specification's
reconstruction against the model's values and spare-syndrome test (P = 16 and 4); ``D_j`` zero
exactly for a repeated position; the list checks, the record flags, the ``n_list`` field and
the trace word.

Environment: ``rebuild_job`` and ``rebuild_positions`` (``dv/env/stimulus.py``) build a job
from the listed positions (random content at the lost symbols, 10% of them right by chance),
the extra errors per codeword and the list as written (a bad one for the invalid-list cases),
the list at a random even offset unless given; ``read_areas`` (``dv/env/err_tools.py``) names
the list as the job's bitmap-stream area; ``rebuild_perf`` (``dv/env/perf.py``) measures the
targets. Every test checks every job's destination, records and completion against the model
and the whole memory at the end. On a build without the rebuild unit in ``rtl/ers.f`` each test
builds its jobs and then fails with "cannot run: unit(s) rbd not in rtl/ers.f yet".

=========================  ====  ==============================================================
test                       cfg   what it covers
=========================  ====  ==============================================================
test_rbd_positions         b e   shipped profiles: one job per e = 1..n-k, positions in the
                                 message, the parity or both, three codewords each; positions
                                 n-1 and 0; e = n-k (unchecked) on three region mixes
test_rbd_puncture          b e   punctured, shortened, fcr != 0 profiles through the registers
                                 (as test_dec_puncture): n_list = 0..n-k-p (e = n_list + p; the
                                 punctured positions alone with no list read), positions p and
                                 n-1, e = n-k unchecked; a fallback job
test_rbd_fallback          b e   e = 1, middle, n-k-2 with codewords clean, with one extra
                                 error, 2v+e at the radius, one and three past it (fallback
                                 corrected or uncorrectable, the decode reasons); e = n-k-1
                                 with one error (uncorrectable)
test_rbd_full              b e   e = n-k: random, the n-k highest and lowest positions, an
                                 error outside the list (rebuilt to the codeword the model
                                 solves, unchecked); e = 0 (no list read): clean codewords
                                 rebuilt, errors decoded errors-only up to t, t+1 uncorrectable
test_rbd_bad_list          b e   dispatch: n_list > n-k, 63, n_list + p > n-k with n_list <=
                                 n-k, odd address (no R of the list or source, no W of the
                                 destination); after the read: entry n, 1023, bit 10 and bit
                                 15 over a valid position, punctured positions p-1 and 0, a
                                 repeat apart and adjacent, first, middle, last, GF(2^8) and
                                 GF(2^10), one and several codewords; each BAD_LIST with zero
                                 counts, nothing written, good rebuild and decode jobs between
                                 them exact
test_rbd_mix               b e   rebuild jobs on queue 0 (and 1 in enterprise), decode (with
                                 and without bitmap), encode and combine-and-decode (two and
                                 three copies) on the last queue, AXI backpressure on every
                                 channel (25%, runs of 6)
test_rbd_abort             b e   abort of queue 0 with a rebuild job writing and the next
                                 reading: one completion each, aborted or OK, output as before
                                 or the model's, one job cut short, ERR_CAUSE.JOB; rebuild jobs
                                 with new lists after the re-enable; the other queue exact
test_rbd_read_errors       b e   SLVERR and DECERR on the list read (READ_ERROR, stream 1),
                                 SLVERR on the second and on the last codeword burst (stream
                                 2); the other jobs exact; ERR_CAUSE.JOB
test_rbd_counters          b e   CW_REBUILT, CW_FALLBACK, CW_UNCHECKED, CW_DECODED, HIST,
                                 ERASURES, the reasons and the AXI beats against the monitor
                                 model over rebuilt, unchecked, fallback-corrected and
                                 fallback-uncorrectable codewords with a decode and an encode
                                 job; the CW_DECISION trace entries with their flags
test_rbd_perf              e     RS(255,239), 16 positions, 64 codewords, read latency 2:
                                 >= 14 input B/cycle; last R to first W <= 32 cycles, worst of
                                 64 and isolated
test_rbd_perf_223          e     RS(255,223) (profile 2 through the registers), 32 positions:
                                 >= 14 input B/cycle
test_rbd_perf_gf10         e     RS(528,514), 14 positions: >= 12 input B/cycle
test_rbd_list_4k           e     RS(255,239), 16 positions, 8-codeword jobs, read latency 2,
                                 the 32-byte list 2, 6, 12, 16, 20 and 26 bytes below a 4 KB
                                 boundary (and 32, 64 inside one page): last R to first W
                                 <= 32 cycles for every codeword
=========================  ====  ==============================================================

Not covered by these tests: the reconstruction engine's own timing budget (constants ready,
initiation interval, in-handshake to first errata row), which the rebuild unit's bench
measures; a rebuild job meeting a profile rewrite; parity errors in a rebuild job.

Cover points
------------

Each bullet: the requirement or corner case, then the test modules that cover it, or "not
yet". ``make coverage`` checks that every test named here passed in the same run.

Registers and clocks

* every global register's reset value and access type, CONFIG0/1 per configuration:
  test_regs_global
* W1C: writes of 0 and of 1, clear of a set bit: test_regs_irq_events, test_irq_error_halt
* interrupt levels through the crossing: irq_error: test_regs_irq_crossing,
  test_irq_error_halt; irq_cq: test_irq_cq, test_irq_coalesce; irq_halt: test_irq_error_halt,
  test_dbg_halt
* SLVERR on unmapped addresses and refused writes (ring sizes, locked profile):
  test_regs_global, test_regs_queue, test_prof_rewrite
* accesses at several clock ratios and phases, back-to-back accesses: test_regs_clock_ratio,
  test_regs_global
* byte and half-word writes: test_regs_strobes
* byte strobes on every writable register, W1C and enable bits outside the strobe:
  test_regs_byte_lanes
* queue and profile registers, profile commit and STATE: test_regs_queue, test_regs_profile,
  test_regs_irq_events
* core-domain reset during a register access: test_reg_core_reset
* read-ahead allowance: PACE_CTRL fixed and measured modes, the cap, PACE_STATUS latency and
  allowance at set memory read latencies: test_regs_pace

Queues and ordering

* submission, completion by phase bit, CQ_HEAD doorbells: test_dec_single, test_dec_jobs
* ring wrap, prefetch across the wrap, phase inversion: test_ring_wrap
* doorbell races: test_doorbell_race
* per-queue completion order, exactly one completion per job, queues interleaved:
  test_queue_interleave, test_dec_jobs
* several queues, WRR share under saturation: test_multi_queue
* CQ full handled by credit: test_cq_credit
* queue abort with jobs in flight and prefetched, abort done, re-enable: test_abort_inflight,
  test_abort_prefetch, test_abort_cq_full
* queue abort while a codeword sits in a solver (corner case): test_abort_solver,
  test_abort_solver_halt
* queue abort while halt-on-failure holds the aborted job's codeword:
  test_abort_solver_halt
* address extension on every AXI address: test_dec_jobs, test_enc_jobs
* interrupt coalescing by count and timeout, descriptor IRQ flag: test_irq_coalesce
* descriptor checks, completing in order: test_desc_checks, test_desc_check_order
* bursts at 4 KB boundaries, unaligned addresses: test_burst_4k, test_dec_jobs
* reads outstanding up to AXI_MAX_RD: test_reads_outstanding
* reads outstanding up to AXI_MAX_RD at the shipped profile with a fixed read-ahead allowance
  at the cap: test_reads_ahead_fixed

Decoding

* 0..t errors, random positions, first and last positions: test_dec_single, test_dec_jobs
* 2v+e at exactly 2t and at 2t+1 (corner case): test_dec_erasures, test_dec_puncture,
  test_dec_combine
* uncorrectable: record flag and reason, data unmodified: test_dec_single, test_dec_erasures
* erasures from the bitmap, erasure overflow: test_dec_erasures
* punctured codes, parity reinserted as erasures, root in the punctured region:
  test_dec_puncture
* shortened codes, root in the shortened region (corner case): test_dec_puncture,
  test_random_profiles
* first consecutive root other than 0: test_dec_puncture, test_random_profiles,
  test_gf10_profiles
* GF(2^10) encode and decode, shortened and punctured: test_gf10_jobs, test_gf10_profiles
* random profiles over the legal range: test_random_profiles
* one-beat and few-beat codewords back to back, codewords faster than the solver:
  test_dec_short_codewords
* profile rewrite while its jobs are in flight (corner case): test_prof_rewrite
* a job on a computing profile not blocking other queues: test_prof_wait
* back-to-back t = 16 codewords, both solvers busy, W stalled (corner case):
  test_dec_paired_solvers
* the solver's degree correction, the last iteration cancelling the error locator's predicted
  top coefficient (corner case; unit benches unit_kes_enterprise and unit_kes_boot):
  test_kes_cancel
* random memory latency and backpressure, reset under traffic: test_dec_jobs,
  test_reset_traffic

Encoding, combining, errors

* encode jobs, GF(2^8) and GF(2^10), punctured output: test_enc_single, test_enc_jobs,
  test_enc_dec_mix, test_gf10_jobs, test_dec_puncture
* three-read combine: majority, disagreement erasures, copies out of order: test_dec_combine
* strict vote of the descriptor flag: every disagreement an erasure, majority symbol kept,
  outcomes that differ from the majority vote, two copies, flag ignored for decode and encode
  jobs: test_dec_combine_strict
* SLVERR on the third copy's last burst (corner case): test_err_combine_last
* read error with the job's other streams still open, error on a job's first beat while the
  job before it is framed: test_err_stream_drain
* RRESP and BRESP SLVERR and DECERR on each stream and channel: test_err_read, test_err_write,
  test_err_desc, test_err_cpl_write, test_err_mid_burst
* an error late in a multi-codeword job, its earlier data and status records in the write
  channels: test_err_late
* random errors and aborts, one completion per descriptor, whole memory image: test_err_random
* codewords of a failed job (abort and read error in a 64-codeword decode job): decided before
  the failure counted and traced as decoded, later ones counted in CW_DISCARDED only, traced
  with reason DISCARDED, never halting, never written; every counter exact over the run:
  test_discard_abort, test_discard_read_error

Monitor

* counters, histogram and trace against the model: test_dbg_counters
* discarded decisions in the counters, the trace and the halt (an armed halt meeting
  discarded uncorrectable codewords): test_discard_abort, test_discard_read_error
* counter snapshot racing increments (corner case): test_dbg_snapshot
* trace wrap, stop-when-full, trigger, drops: test_dbg_trace_modes, test_dbg_trace_trigger,
  test_dbg_trace_drops
* error injection: test_dbg_inject; under back-pressure to the packer: test_dbg_inject_stalls
* halt, readout, resume: test_dbg_halt
* monitor registers and window: test_dbg_regs
* profile constants through the window: test_dbg_prof_const
* stall counters beyond the CYCLES bound: test_dbg_stalls; counter saturation: the formal
  proof of the counter bank (section "Formal")
* trace drops: test_dbg_trace_drops drops events in the enterprise configuration only (5 of
  160 in its last run). In boot no test drops one: a drop needs a second event of one type
  while a lower type's entry keeps the first in its holding register, or a read and a write
  error in the same cycle, and boot's event rates (a descriptor every eight beats of the 32-bit
  bus, a dispatch every three cycles or more, decisions at the single solver's pace) never
  bring two events of one type that close; the tests cannot schedule the two errors into one
  cycle. Drop counting in boot rests on the configuration-independent trace logic.

Performance

* decode rate, read busy, latency of RS(255,239) at memory read latencies 2, 64 and 128:
  test_dec_perf
* encode rate of RS(255,239) at memory read latencies 2 and 128: test_enc_perf
* RS(528,514) decode rate at memory read latencies 2 and 128: test_dec_perf_gf10
* fixed memory read latency of the test memory: test_mem_read_latency
* job rate of one-codeword jobs on eight queues (measured, no target): test_dec_job_rate
* three-read combine rate: test_combine_perf
* decode rate with the monitor running: test_dbg_perf

Rebuild path (next release)

* e = 1..n-k at random positions in the message, parity and punctured regions:
  test_rbd_positions, test_rbd_puncture
* e = n-k, unchecked (and an error no check can see): test_rbd_full, test_rbd_positions
* e = 0, no list read: test_rbd_full, test_rbd_puncture
* fallback corrected (2v+e <= n-k) and uncorrectable: test_rbd_fallback, test_rbd_puncture
* bad list at dispatch (too many entries, odd address) with no data traffic, and after the
  read (out of range, repeated) with nothing written: test_rbd_bad_list
* rebuild beside decode, encode and combine-and-decode on other queues, backpressure:
  test_rbd_mix
* abort during a rebuild job: test_rbd_abort
* read error on the list and on a codeword burst: test_rbd_read_errors
* rebuild counters and the trace flags: test_rbd_counters
* rebuild rate and latency targets: test_rbd_perf, test_rbd_perf_223, test_rbd_perf_gf10

RAM parity (next release)

* detection in the read reorder buffer, data stream (job failed): test_par_rob_data,
  test_par_last_cw; descriptor stream (descriptor failed, tag 0): test_par_rob_desc
* detection in the write burst buffers: data test_par_wbuf_data, records test_par_wbuf_rec,
  completion entries (CQ error state) test_par_wbuf_cpl
* detection in the codeword buffer: test_par_cbuf; errata store: test_par_errata; both in one
  cycle (capture rank): test_par_two_rams
* detection in the Chien erasure flags: test_par_eflags
* detection in the descriptor prefetch, tag kept or lost: test_par_prefetch,
  test_par_prefetch_all
* detection in the trace RAM (PERR, no job affected): test_par_trace
* parity error meeting a queue abort: test_par_abort
* injection readback and cancel: test_par_inj_cancel

Rebuild path (next release; unit benches unit_rbd_enterprise and unit_rbd_boot)

* every e from 1 to n-k, punctured profiles, positions in message, parity and punctured
  regions: test_rbd_every_e
* e = n-k, unchecked flag: test_rbd_unchecked, test_rbd_every_e
* fallback with one and with several extra errors: test_rbd_fallback
* e = 0, empty list without puncturing: test_rbd_empty
* bad list: entry at or above n, below p, bits 15:10 set, repeated: test_rbd_bad_list
* decode codewords and discarded rebuild codewords passing unchanged, in order, at full rate:
  test_rbd_interleave, test_rbd_discard, test_rbd_full_rate
* jobs back to back, reset under traffic: test_rbd_jobs, test_rbd_reset
* the rebuild unit's cycle budget: test_rbd_perf

Status
------

Every unit, the monitor included, is in ``rtl/ers.f`` and runs at the top level. ``make test``
on the integrated design (six benches in parallel): every test passes in both configurations
except the known failures of ``dv/known_failures.txt``, each with its reason in the known-issues
list. The performance figures are in the README with the bench that measured them. The
top-level benches build with only the ports of ``ers_top`` public to cocotb
(``dv/top/ers_top_public.vlt``); the internal checkers start once the synchronized reset has
been seen asserted. ``make formal`` passes. The mutant table's notes give the last
``make mutants`` result per planted bug; the run is part of the CI command.

Weaknesses of the environment
-----------------------------

* The model's decision for uncorrectable codewords fixes the reason code (degree failure or
  root count) from a textbook Berlekamp-Massey; a solver that reaches the same verdict by
  another route with another reason is reported as a mismatch.
* For uncorrectable codewords the record's n_erasures is expected to be the erasure count;
  only hard decoding exercises it so far.
* The SQ head of a completion is checked to lie between the descriptor and the tail, not
  against a cycle-exact value.
* The memory model serves write bursts one at a time; read bursts of different IDs return out
  of order only where a test installs the reordering read process (``dv/env/axi_reorder.py``).
* A failed encode job's codewords are split between CW_ENCODED and CW_DISCARDED at the cycle
  of each one's last encoder beat, which the ports do not show; the tests fail decode jobs
  only, so the encoder's half of the rule is checked only for jobs that do not fail.
* The discard tests read the AXI_ERROR entry as an AXI response: a read command cut short by
  the failure, which the read engine closes with a dummy entry, is expected to give none.
* In boot the discard tests trace decisions, AXI errors and aborts only (16 entries), and the
  job behind the aborted one is taken as dispatched before the abort (it is submitted with it
  while the job slots are free); in enterprise its dispatch entry is checked.
