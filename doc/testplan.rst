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
* A test's figures (``perf_enc.json``, ``perf_dec.json``) are written to the build folder; the
  simulator runs in the bench's source folder, so no test writes a file there.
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
                    and beat count; reset with ``core_rst_n``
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
test_desc_checks             both   bad opcode (0, 4, 15), count 0, combine with 0 or 1 copies,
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
test_reset_traffic           both   both resets in the middle of three 32-codeword jobs with
                                    stalls; bring-up on fresh rings and two clean jobs with
                                    every check
test_enc_perf                ent.   64-codeword RS(255,239) encode job, no stalls: codeword bytes
                                    written / cycles from the first to the last data W
                                    handshake; also the cycles from the first data R to the
                                    first data W and the W beats with partial strobes; figures
                                    printed and written to ``perf_enc.json``; a missed target
                                    is reported, not failed; wrong data fails
test_dec_perf                ent.   64-codeword RS(255,239) job, at most 8 errors per codeword, no
                                    stalls: input bytes per cycle and AXI read busy over the
                                    first to last data R handshake, latency from each codeword's
                                    last data R to its first W byte, and of an isolated codeword;
                                    figures printed and written to ``perf_dec.json``; a missed
                                    target is reported, not failed; wrong data fails
static_regmap                -      ``sw/ers_regs.h`` against ``ers_reg_pkg`` and ``ers_pkg``:
                                    offsets, values, bits, descriptor / completion / record layout
static_sw_driver             -      ``sw/ers_drv.c`` with gcc ``-fsyntax-only`` (C99, -Wall
                                    -Wextra -Werror -pedantic) and a host build against a register
                                    model: CONFIG decoding, register writes of queue set-up and
                                    submission, descriptor packing and completion / record
                                    unpacking against the model
static_model                 -      model against reedsolo and galois for every shipped profile
                                    and shortened, fcr != 0 and punctured codes: decoding at
                                    2v+e+p = n-k, one past it, erasure overflow; packing round
                                    trips
===========================  =====  =============================================================

Targets measured (enterprise; the specification's targets table): decode input bytes per
cycle (>= 14), AXI read busy (>= 85 %), latency (<= 48 cycles), encode bytes per cycle
(>= 15). RS(528,514) decode and three-read combine rates are not measured yet.

Cover points
------------

Each line: the requirement or corner case, the test that covers it, or "not yet".

Registers and clocks

* every global register's reset value and access type: test_regs_global
* CONFIG0/1 per configuration: test_regs_global (both configurations)
* W1C: writes of 0 and of 1 to clear bits change nothing; clear of a set bit; set and clear
  in the same cycle: test_regs_irq_events (the same-cycle race: not yet)
* interrupt levels: irq_error: test_regs_irq_events, through the crossing at six clock
  settings: test_regs_irq_crossing; irq_cq, irq_halt: not yet
* SLVERR on unmapped addresses, on refused writes: unmapped in test_regs_global; ring sizes
  below 2 and doorbells past the ring size in test_regs_queue; locked profile write: not yet
* accesses at several clock ratios and phases: test_regs_clock_ratio
* back-to-back accesses, reads and writes interleaved: test_regs_global, test_regs_clock_ratio
* queue and profile register reset values and access types: test_regs_queue,
  test_regs_profile
* profile commit, computation and STATE: test_regs_profile, test_regs_irq_events

Queues and ordering

* one queue, submission, completion by phase bit, CQ_HEAD doorbells: all test_dec_*
* ring wrap and phase inversion: test_dec_single (more jobs than ring entries)
* per-queue completion order, exactly one completion per job: every traffic test
* SQ head reported in completions: every traffic test (range check)
* several queues, WRR share under saturation: test_multi_queue; CQ credit back-pressure
  (CQ smaller than the jobs outstanding): not yet
* queue abort with jobs in flight and prefetched, abort done: not yet
* address extension (ADDR_EXT) on every AXI address: test_dec_jobs (0x5A5A5A, rings in the
  same window), test_enc_jobs (0x3C3C3C)
* interrupt coalescing (count, timeout), descriptor IRQ flag: not yet
* descriptor checks (bad opcode, count 0, copies, invalid profile): test_desc_checks;
  profile with n-k above 2*T_MAX: not yet

Decoding

* 0..t errors, random positions; first and last positions: test_dec_single, test_dec_jobs
* 2v+e = 2t exactly: v = t in test_dec_single; with erasures: not yet
* 2v+e = 2t+1: needs an erasure: not yet (2t+2 with v = t+1 in test_dec_single)
* uncorrectable: record flag and reason, data unmodified, n_uncorrectable: test_dec_single,
  test_dec_jobs
* miscorrection past the radius: accepted when the model, reedsolo and galois agree
* 64 contiguous codewords per job, jobs back to back: test_dec_jobs
* unaligned source and destination, record array at dst + roundup16: test_dec_jobs
* random memory latency and backpressure: test_dec_jobs, test_reset_traffic
* reset in the middle of traffic, clean run after: test_reset_traffic
* erasures from the bitmap, erasure overflow: not yet
* punctured codes (parity reinserted as erasures), root in the punctured region: not yet
* shortened codes other than n = 255, root in the shortened region: not yet
* first consecutive root other than 0: not yet
* GF(2^10) (RS(528,514), boot RS(528,520)): test_gf10_jobs (encode and hard decoding)
* profile rewrite while its jobs are in flight (refused, lock): not yet
* back-to-back t = 16 codewords with both solvers busy and the write channel stalled: not yet
  (needs a t = 16 profile)
* queue abort while a codeword sits in a solver: not yet

Encoding, combining, errors, monitor

* encode jobs: RS(255,239) (boot RS(255,247)): test_enc_single, test_enc_jobs,
  test_enc_dec_mix; GF(2^10): test_gf10_jobs; shortened, fcr != 0 and punctured output: not
  yet
* three-read combine: majority, disagreement erasures, SLVERR on the third copy's last burst:
  not yet
* RRESP / BRESP SLVERR and DECERR on each stream and channel (job fails with its detail,
  others unaffected, WSTRB = 0 bursts, completion after the drain): not yet (the memory model
  schedules them)
* counters, snapshot racing increments, histogram, trace and stop-on-uncorrectable, error
  injection, halt and readout: not yet (monitor not built)

Performance

* decode rate, read busy, latency of RS(255,239): test_dec_perf
* encode rate of RS(255,239): test_enc_perf
* RS(528,514) decode rate, combine rate: not yet

Status
------

Run with ``dv/run.py --only top_``. At the time of writing the design holds the register block,
the top level and the encoder; the queue manager, data mover, packer, profile unit and decode
datapath are not in ``rtl/ers.f``.

* Passing, both configurations: test_regs_global, test_regs_clock_ratio; static_regmap,
  static_sw_driver, static_model.
* Failing: test_regs_strobes: a write with AWADDR bits 1:0 not zero is answered SLVERR and not
  written (for example SCRATCH at 0x0039 with WSTRB 0010).
* Failing because units are not built: test_regs_queue (queue manager), test_regs_profile and
  test_regs_irq_events (profile unit), test_desc_checks, test_dec_single, test_dec_jobs,
  test_multi_queue, test_reset_traffic, test_dec_perf (queue manager, data mover, packer,
  profile unit, decode path).
* Performance figures: none measured yet.
* The traffic tests' own logic (driver, scoreboard, monitor, figures, watchdog, error
  injection) has so far run only against a Python stand-in of the engine outside the
  repository; that says nothing about the design.

Weaknesses of the environment
-----------------------------

* The model's decision for uncorrectable codewords fixes the reason code (degree failure or
  root count) from a textbook Berlekamp-Massey; a solver that reaches the same verdict by
  another route with another reason is reported as a mismatch.
* For uncorrectable codewords the record's n_erasures is expected to be the erasure count;
  only hard decoding exercises it so far.
* The SQ head of a completion is checked to lie between the descriptor and the tail, not
  against a cycle-exact value.
* The memory model serves read bursts in AR order (no reordering across IDs) and write bursts
  one at a time; out-of-order responses are not exercised.
