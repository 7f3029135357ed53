Known issues
============

Each failing test, missed target, unbuilt feature and known weakness, a line and a reason each.
Test names are those printed by ``make test``; the failing ones are also listed in
``dv/known_failures.txt`` so that they are reported without failing the run.

Failing tests
-------------

* ``top_boot_errors.AbortSolverTest``: this test proves the requirements' corner case "queue
  abort while a codeword sits in a solver" from port-visible bounds (trace timestamps and AXI
  handshakes) that hold whatever the stalls; in boot its one solver holds a codeword for n-k = 8
  cycles, below what those bounds resolve, so it reports "not reached" (a limit of the test,
  not a wrong completion). The enterprise test passes. The corner itself is reached and checked
  in both configurations by ``AbortSolverHaltTest``, which starts each attempt from an idle
  engine, where the specification's latencies place the codeword in its solver exactly.

* ``top_wide_perf.RbdPerf223Test`` (rebuild path, wide configuration): RS(255,223) with 32
  erased positions is rebuilt at 18.05 input B/cycle against the wide target of 28 (a read
  window of 904 cycles for 64 codewords). The rebuild unit computes its values and check from
  the plain syndromes, but every codeword still passes the
  erasure unit (its output carries the codeword, as a skip token when rebuilt, to the solver
  bank in order), whose initiation interval is ``max(B, ceil(e/2))`` cycles: 16 cycles a
  codeword for e = 32 against 8 beats at P = 32 (with e = 8 and 16 the same job runs at 32.0
  B/cycle). Enterprise is not affected (B = 16 = ceil(32/2)). What is left: a rebuilt codeword
  that bypasses the erasure unit's engine.

* ``top_enterprise_perf.DecPerfLat192Test``: RS(255,239) decode of 64 codewords at a memory read
  latency of 192 cycles, which ``AXI_MAX_RD`` (16) bursts of 16 beats cover, runs at 13.71 input
  B/cycle (read busy 85.7%) against 14: copy 0 may hold at most 11 of the 16 read slots (the
  reorder buffer's list cap, which keeps slots for the other streams), so above about 176 cycles
  the reads outstanding, not the read-ahead allowance, set the rate (measured outside the suite:
  15.57 at 160 cycles, 13.27 at 200, 11.41 at 240). The specification's decode figures hold at
  any latency that ``AXI_MAX_RD`` bursts can cover. What is left: a copy-0 cap that follows the
  streams a job reads.

Missed targets
--------------

* The wide configuration's rebuild rate of RS(255,223) with 32 erased positions (the failing
  test above). Rebuild path (next release): the targets of ``top_enterprise_perf`` are met since the
  values and the spare check come from the plain syndromes and a rebuild job's read pacing
  limit is three codewords (``RbdPerfTest``: RS(255,239) with 16 erased positions, last R to
  first W 30 cycles worst of 64 and 29 isolated, target 32, 15.53 input B/cycle; 36, 38 and
  15.56 before; ``RbdPerf223Test``: 15.48 B/cycle, target 14; ``RbdPerfGf10Test``: 16.0,
  target 12). The isolated codeword is a one-codeword job, so its first row waits for the job's
  constants (25 cycles after its list; 3 cycles of margin under the target); the later
  codewords of the 64-codeword job are set by the pacing limit, because the write port (data
  and records) is slower than the R port.

* RS(255,239) decode at memory read latencies above about 176 cycles, which ``AXI_MAX_RD``
  bursts cover (the failing ``DecPerfLat192Test`` above).

Besides these, every target of the performance benches is met and every performance test fails
on a miss (``make test``, benches ``top_enterprise_perf`` and ``top_wide_perf``; the wide
figures are in the README, "Next-release features landed"): RS(255,239) decode at memory read
latencies of 2, 64 and 128 cycles (14.85, 15.38 and 15.54 input B/cycle, read busy 92.8, 96.1
and 97.1%, worst latency of 64 codewords 42, 43 and 45 cycles, isolated 41, 42 and 42) and after
a rise from 2 to 128 between two jobs, encode and RS(528,514) decode at 2 and 128 cycles, the
three-read combine, and the decode rate with the monitor running.

Unbuilt features and checks
---------------------------

* Next-release features not built yet: GMD soft-decision trials and cross-die product-code
  decoding (the architecture's next-release section). RAM parity, the erasure-only rebuild
  path and the 32-symbol-per-cycle configuration (wide) are built.
* Wide configuration: ``make synth CONFIG=wide`` of the whole top has not finished (a design of
  about twice the enterprise cells; the enterprise synthesis of the release 1.0 design took 108
  minutes): its one run was in Yosys' optimisation before technology mapping after 2 hours 36
  minutes and did not finish. Its 500 MHz figure before placement and its cells and area by unit
  are not measured. ``make synth CONFIG=wide UNIT=<module>`` elaborates a unit's interface ports
  at the interfaces' default parameters (16 lanes, 128-bit data): for every unit whose
  interfaces carry lanes or bus data the run removes what reaches only the lanes past those
  widths (the Chien search's run lost its value-scan lanes 17 to 31), so only the solver bank's
  run (interfaces sized by T_MAX) and the data mover's through its plain-port form
  ``ers_dm_flat`` are figures of the wide units; the packer and the profile unit refuse such a
  run at elaboration. The wide configuration is not laid out.
* Layout: the release sign-off ran ``make pnr``'s steps with the target's own commands (its
  synthesis, the budget step, each piece's cut and flow, the summary, the assembly check) in two
  lanes, one piece past 40,000 cells at a time beside one small piece, not as one run of the
  target, whose loop lays the pieces out one after another (about 8 hours on eight cores); the
  summary and the assembly check read the pieces of those runs, all cut from one netlist (its
  hash checked in every piece).
* Layout: the codeword buffer's piece may use the platform's HB4xp67 hold buffer, which the
  platform's list of cells not to use excludes with every reduced-drive cell (``syn/config.mk``
  gives the reason: with BUFx2 alone its hold repair needs more buffers than the repair
  allows); its layout has no DRC violation.
* Layout: the errata merge's piece takes a second hold repair after the clock tree step, to
  12 ps above zero with buffers up to 40 % of its instances (``syn/pnr/cts_hold.tcl``;
  ``syn/config.mk`` gives the reason: with the flow's one repair to 5 ps its routed hold slack
  at the fast corner was -0.9 ps, and the flow's repair to 12 ps stops at its limit of 20 %);
  the second repair added 245 hold buffers to the first one's 380 in a piece of 1,689 cells.
* Layout: the whole-top synthesis does not give the same netlist of a unit whose RTL did not
  change when another unit's did (between three runs of the boot synthesis whose RTL differed
  only in the write engine and then in the top's fork, the queue manager, the monitor, the
  codeword buffer and the packer and combiner changed, the other units did not), so a piece's
  layout holds only for the netlist it was cut from, and any change of the RTL's logic calls
  for every piece to be laid out again from one new synthesis. The same design gives the same
  netlist: the synthesis keeps no source positions (``SYNTH_REPEATABLE_BUILD``), and two runs
  of the boot synthesis from two clones whose RTL differed in comments and line positions only
  wrote the same file byte for byte (sha256 de0245b6...03f5), so pieces laid out in several
  runs of the target's steps from that netlist belong to one design (the summary checks each
  piece's netlist hash).
* Layout: the wires of the assembly are laid out by no piece. A wire between units is timed by
  the budgets' allowance W = 100 ps at each crossing; a wire from a unit to a port of
  ``ers_top`` by the capture margin against the port's 30 % (937.3 ps at the least). The
  assembly check (integration guide, "Layout") joins the pieces' parasitics but gives those
  wires none, and models the assembled clock tree as one that brings every piece's reference
  flop, and the logic outside the engine, the clock edge at one time; no such tree is built
  (the pieces' insertion delays at their reference flops differ by up to about 195 ps at the
  slow corner).
* Two of the thirty mutants (c04, c05) are waived with an argument, not proved: each depends on
  other units' behaviour, which an equivalence check of the one module cannot see (the table's
  notes give the arguments).

Known weaknesses
----------------

* Lint: ``make lint`` reads the RTL of each configuration; the bound checkers (``dv/sva``) are
  compiled by Verilator in the benches only. slang, run on them by hand, reports identifiers of
  the register package used in ``ers_dbg_bind.sv`` as undeclared (``TEV_CW_DECISION``,
  ``PINJ_ARM_BIT``, ``TRC_PERR_BIT``) and refuses ``$bits`` of hierarchical references in
  ``ers_enc_bind.sv``, which Verilator accepts; Verilator -Wall warns on two width extensions
  and an unused signal in ``ers_dbg_chk.sv``.
* Unit boundaries (architecture chapter, "Interfaces": registered outputs, and a ready used
  combinationally by another unit only through a skid buffer), found by a review of every
  stream boundary's port-to-port paths (Yosys on the enterprise parameters, generic gates, no
  timing): the encoder's ``in.ready`` is logic of its input beat's profile field (the loaded
  matrix's profile compared with ``in.ctx.prof``; in the wide form also ``sof`` and ``eof``),
  and the packer takes it into its output control, so a path runs from the packer's output
  register through the encoder and back into the packer in one cycle; the monitor's release
  gate (``ers_dbg_halt``) drives ``rel_out.valid`` from ``rel_in.valid``, ``sof`` and the buffer
  slot's decode and passes the payload as wires and ``rel_in.ready`` as an AND of the data
  mover's ready, so the codeword buffer's output reaches the data mover's merge, byte packer and
  write engine through it (the budgets' smallest capture margin is on that crossing); the
  syndrome computer's ``out.ready`` is an AND of the erasure unit's and the rebuild unit's
  readies (both registers or one gate from one) in the top's syndrome fork. Each is timed by
  the budgets like any crossing (the boot layouts of the encoder, the packer and the monitor
  pass on them, with the encoder's and the monitor's smallest setup slacks at the slow corner,
  6.5 ps and 4.6 ps, on the encoder's ready and the release gate's outputs),
  none has been changed: a skid at the encoder's input costs a cycle of encode latency (no
  target); a skid at the release gate costs a cycle of decode latency, and the wide
  configuration's worst latency at 128 cycles of read latency is at its limit of 48; a release
  enable registered per buffer slot would not.
* Wide configuration: the top-level benches run the cases listed in the test plan ("Wide
  configuration"): of the monitor, the rebuild path, RAM parity and the registers these are
  error injection over 32 lanes, halt readout, the trace trigger, the profile constants in the
  debug window, ``RegsGlobalTest``, two rebuild cases and the RS(255,223) rebuild rate, and
  seven parity cases (reorder buffer, write burst buffer data and records, codeword buffer,
  errata store, erasure flags, prefetch). The other rebuild, parity (``ParWbufCplTest``,
  ``ParTraceTest``), monitor and register cases run in enterprise and boot only. Decode
  codewords with more than 16 erasures run below the full rate at P = 32 (the erasure unit's
  interval, ``ceil(e/2)`` cycles against 8 beats); no target covers them. The decode write port
  carries a codeword's data and record in 8.22 beats against 7.97 R beats, so the latency of a
  long job's later codewords grows until the read pacing's limit holds them (worst 48 cycles at
  a memory read latency of 128, the target's bound). The read-ahead allowance is 0 after reset
  until the first copy-0 latency sample, so R idles about 70 cycles at a job's start at a
  128-cycle memory. The encoder's ``in.ready`` at P >= 2*T_MAX depends on the input beat's
  ``sof`` and ``eof`` as well as registers. The erasure unit's input releases its queue entries
  a cycle late (deeper queues at P = 32 cover it for the tested codes; single-beat codes are not
  measured at full rate), and an e = 0 codeword can wait up to 5 cycles behind an e > 0 one. The
  monitor's capture rings are flip-flop arrays outside the RAM wrappers (each at most 3,300
  bits). Eight buffer slots are the most that the 3-bit buffer slot field of the codeword
  context holds. Unit synthesis before placement leaves negative fast-corner hold at
  flip-flop-to-macro inputs (codeword buffer -48.1 ps, Chien search -48.4, queue manager -38.1,
  data mover -30.7) to the layout's hold repair.
* Test runner: the benches of one build run side by side once it is built; the model's
  per-cycle code is compiled at -O1 and the mutants' quick builds at -O0 (Verilator's default
  is -Os): a compiler fault at one level would not be seen at another. In one integration run
  a freshly built enterprise model failed to compile (a generated file referred to members its
  header lacked) and the next build of the same folder passed; the cause was not found.

* Rebuild path (next release): one set of reconstruction constants, so a rebuild job's first
  codeword waits for its constants (``ceil(e/2)+9+max(m, ceil(e/2))`` cycles after its list: 25
  for e = 16, 41 for e = 32, and only once the previous rebuild job's last codeword has left the
  value array); back-to-back rebuild jobs pay that at each job start. The coefficient matrix is
  ``(2*T_MAX)^2`` symbols of flip-flops (10,240 bits in enterprise and wide; about 21,000 bits
  for the unit, counted from the RTL, not synthesized). A rebuild codeword whose erasure count
  differs from its job's (possible only after a failed list read, or with injected erasure
  flags) is passed to the solver bank unchanged; the count is the syndrome computer's, which
  counts the lanes the erasure unit counts (not asserted across the two units). A list read that
  fails part-way hands the rebuild unit the entries of its good beats, so the unit may also find
  the list bad; the job's first error (the read error) names it. The codeword buffer waits for
  every row of each codeword from the source that decides it (asserted); the solver bank takes a
  skip token per rebuilt codeword, two cycles of a solver's turn each. The rebuild unit adds a
  register stage (and the errata merge another) to every decode codeword's latency (README,
  "What works now (release 1.0 scope)", performance table), and while it spaces rebuild
  codewords (``max(R, rows)`` cycles) it holds the syndromes of the next codeword, a decode
  codeword's included, in the syndrome computer's result register. Its verdict queue (8 entries)
  is sized by an argument (the erasure unit's depth between its syndrome input and its output),
  not a proof. Two combinational paths end in the rebuild unit's kes register: the spare check
  (an OR over the check lanes) through the verdict into it, and, for a job without spare check,
  the syndrome input's load decision; neither has been timed. ``make synth CONFIG=enterprise
  UNIT=ers_rbd`` was run with an earlier value array only; the present unit was not synthesized.
  The rebuild job's pacing limit (three codewords at up to 128 bits, 5.75 at 256 bits) was
  measured in enterprise only.

* RAM parity (next release): the status record of a codeword enters the record path when its
  release starts, so when a later row (row b > 0) of that codeword fails its check the record
  may already be written; the job completes with status PARITY and its destination, records
  included, is undefined (specification, "RAM parity").
* RAM parity: a data beat passed straight to W from an empty write burst buffer is not read
  from the RAM and so not checked; an injection into that buffer (RAM 1) is seen only for
  beats that wait in it (the test holds W back). A failing data beat sent with WSTRB = 0 is not
  counted by the read pacing, so the slot's count stays one beat high until the job's failure
  clears it.
* RAM parity: ``PAR_CAPTURE`` keeps only the first error until ``ERR_CAUSE.PARITY`` is cleared;
  later errors are counted in ``PAR_ERR`` only. ``PAR_ERR[8]`` counts window reads of failing
  trace entries, not entries. Trace entries never written since reset are returned unchecked,
  and the count of written entries is not cleared by ``TRC_CLEAR``.
* RAM parity: when a byte holding a prefetched descriptor's SQ head fails, its completion
  reports the queue's SQ head at dispatch (at or past the descriptor) instead of its own. At
  boot the prefetch's checks read the reserved descriptor bits, so synthesis keeps them (280
  flops).
* RAM parity: ``make synth UNIT=ers_dm`` (and any unit whose parity report interface has more
  than one entry) elaborates the unit alone with the interface's default of one entry; the
  data mover then drives its reorder-buffer report only, so its unit figures leave out the
  burst-buffer report registers (a few tens of flops).
* RAM parity: its cost was measured by unit synthesis for the codeword buffer, the data mover,
  the queue manager and the monitor in the enterprise configuration and for the monitor in
  boot (README, "Next-release features landed"); the Chien search and the register block were
  not synthesized with parity, nor the boot codeword buffer and queue manager, and ``make
  synth CONFIG=boot UNIT=ers_dm`` stops at elaboration (its interface defaults) as before.
* RAM parity tests: the behavioural macro models keep their output when not read, so the
  wrappers' hold register is never exercised (a wrapper that took the macro output every cycle
  passes every simulation); the bound checker's per-RAM "injection armed" flag follows the core
  reset, so a word written with an injection before a reset and read after it would be flagged;
  the generic register test writes ``PAR_INJ`` with ARM set, which arms real injections until the
  next reset (no register test runs traffic after it).
* Queue abort and job errors: a codeword of a failed job is discarded from its decision on
  (the specification's rule); before that it still takes its time in the syndrome computer,
  the erasure unit, a solver and the Chien search, and a codeword decided before its job
  failed is counted as decoded. Which codewords of a failed job were decided before the
  failure depends on the cycle of the failure; the tests take that split from the trace and
  then demand exact counters (``DiscardAbortTest``, ``DiscardReadErrorTest``).
* Abort done and the CQ error state both raise ERR_CAUSE.JOB; there is no cause bit of their
  own.
* Checkers: in one boot top-level build outside the suite (a probe of the packer's output, seed
  5), the monitor checker's ``a_par_cnt_inc`` fired at 2 ns, before any traffic, and not with
  seed 1; the suite's seeds never show it. It may be a property not held off until the first
  synchronized reset under random initial state; not investigated.
* A core-domain reset shorter than three reg_clk cycles may be missed by the register block's
  crossing (the access is then answered as without a reset).
* Coding standard, control state without a reset: a review of every register without a
  synchronous reset in ``rtl/`` (reading each block; no tool) found 112 that hold control state
  by a strict reading (counts of beats, codewords, rows or steps left, pointers, selects and job
  constants held across a job), mostly loaded before use under a reset valid, busy flag or
  state: 54 in the packer and combiner's control (``ers_rc_ctrl``: beats left in the codeword,
  codewords left in the job, the next beats' lane counts), 16 in the data mover (the read
  command's beats left and address, ``ers_dm_rd_gen``; the write channel's burst address), 13 in
  the queue manager, 10 in the rebuild unit (the step and row counters of ``ers_rbd_mac`` and
  ``ers_rbd_const``), 5 in the codeword buffer, 4 each in the erasure unit (``room_q`` and the
  group count ``mod_cnt``, which its chapter lists as datapath) and the Chien search, 2 each in
  the monitor, the register block and the RAM wrappers (their read valid). In each case a reset
  would change no behaviour after reset; where the next value depends on the register itself
  (the form of the write engine's beat count, which did keep an X in the gate-level netlist and
  has a reset now), the netlist can keep an X after the first load in a four-state simulation
  from X. The gate-level tests from X pass on the present netlist (README, "What works now
  (release 1.0 scope)"), so none of the others shows it there; they are not reset, and several
  unit chapters list such registers as datapath "written before read".
* Reset synchronizer (``ers_rst_sync``): its output flop takes the raw reset input as well as
  the synchronized one (``rst_out <= meta || rst_in``, assertion in one edge), so at the edge
  where the reset input rises while ``meta`` is 0 the output flop samples an asynchronous input
  and can go metastable; it drives the synchronous reset of its whole domain, so for that one
  cycle part of the domain may be reset and part not. Release is synchronized (``meta`` hides
  the input). With the reset held for three cycles of the slower clock, as the integration
  guide demands, the next edge resets every flop, so the effect is one cycle of partial reset
  during the reset; a reset input that glitches for less than a cycle could leave a partial
  reset with no follow-up. A plain two-flop synchronizer (``rst_out <= meta``) removes the
  hazard at the cost of one more edge of assertion latency; not made (it changes the top's
  and the register block's netlists).
* RAM parity tests: ``PAR_INJ`` has no beat select, so a completion entry whose later beat alone
  fails is not tested (``ParCplPartialTest`` fails the first one to four beats of an entry).
* Write errors: the bound on reads after a job's write error response (no copy-0 AR more than 3
  cycles after the failing B handshake, ``WriteErrorHangTest``) is the test's reading of "from the
  cycle after" with the AR skid buffer; the specification gives no figure.
* Test runner: a bound assertion that fails stops the simulation of its bench, so the bench's
  later test cases are reported failed without a message of their own (``StatusBypassTest`` is
  placed last in the error benches for this). ``test_dec_perf.py`` and ``test_enc_perf.py`` hold
  several test classes each (one per memory latency), against one test per file.
* Read scheduling: a decode job's erasure bitmap is issued after its copy-0 command, so its first
  codeword may wait about one copy-0 burst for the bitmap; not measured. In the first job after
  reset the first W beat follows the first R beat about 35 cycles later than in later jobs; not
  investigated.
* A descriptor fetch burst can wait for a free reorder-buffer slot while the write channel is
  stopped (the slots are shared by all read streams, as the architecture specifies).
* Solver: an e = 0 codeword loaded in the cycle of the previous codeword's last iteration takes
  n-k+1 cycles (only at the bank's pace limit). The degree correction after a cancelled last
  update is exercised by ``KesCancelTest`` only, on random syndromes with one coefficient solved
  for the cancellation (real error patterns give such a tie about once in 2^m); odd iteration
  counts rarely give one.
* Chien search: the enterprise erasure-flag FIFO (128 x 33 bits) is one register-file macro;
  its read address has -51.7 ps of fast-corner hold before placement (``make synth
  CONFIG=enterprise UNIT=ers_csee``), left to the layout's hold repair like the other macros.
  The decision scan's stage 2 (zero detect, 32-input popcount, compare) is the unit's worst
  register-to-register path in that run, +649.4 ps.
* Chien search: stage 3 of each lane holds the inverse ROM and one variable multiply in series
  (the architecture's rule is one multiply and a small XOR tree per stage), so that the new
  denominator sigma_odd*Gamma + sigma*Gamma_odd takes no extra cycle; measured before placement
  (``make synth UNIT=ers_csee``): +691 ps on that path in boot, +463.5 ps worst in the enterprise
  unit.
* Monitor: the first-read trace event marks the copy-0 command handshake into the read engine,
  not the AR; entries of different event types may reach the trace RAM out of timestamp order;
  the halt capture rings take about 10k flops in the enterprise configuration; while a halt is
  armed each codeword's release waits about one cycle for its decision.
* RAM wrappers: the read-valid register of the macro arrangement is not reset (the wrappers have
  no reset port); a read and a write of the same address in one cycle is undefined at the
  macros (no user does this).
* Queue manager: dispatch runs at most once every three cycles. The rate of one-codeword jobs
  is bounded by the four job slots over a slot's life of about 95 cycles from grant to take
  (read, decode pipeline, write and B responses, which the retire rule makes inherent): 40.6
  completions per 1,000 cycles and 10.35 input bytes per cycle over 256 RS(255,239) jobs on
  eight queues (``make test``, ``top_enterprise_perf``, ``DecJobRateTest``; a measurement, the
  specification sets no target).
* Boot area of the control units: after their cuts the data mover, the monitor and the queue
  manager are each still larger than the boot decode datapath (unit chapters, "Area"). What
  remains is mostly storage the architecture asks for: in the data mover the reorder buffer (64 x
  34 bits, flops below the macro size), command FIFOs deep enough never to refuse a command,
  which still hold 64-bit addresses (the queue manager keeps 40 bits and one extension per
  slot), and the burst buffers, whose depths were not cut because no boot bench measures boot's
  rate; in the monitor the halt capture rings and snapshot (about half the enterprise monitor,
  49,066 cells in ``make synth CONFIG=enterprise UNIT=ers_dbg``), which could live in
  register-file macros. ``make synth CONFIG=boot UNIT=ers_dm`` stops at elaboration: a unit
  synthesized alone takes its interface ports at the interfaces' default (enterprise)
  parameters, which the data mover's parameter checks refuse in boot; its boot figures come
  from the whole-top synthesis.
* Codeword buffer: one-row codewords are released at one every two cycles; the errata store is
  a second RAM of one longest codeword per slot (slot-addressed errata).
* Test environment: the memory model writes one burst at a time; AxiRam's own read process
  serves one read burst at a time and queues two ARs unless a test raises it, so the combine and
  monitor performance figures are measured with two (the decode, encode and RS(528,514)
  performance tests use the memory's fixed read latency, which takes every AR at once); the
  fixed read latency is at least 2 cycles and answers bursts in AR order only; the
  random-error test uses rings that do not wrap; the paired-solver test cannot observe that
  both solvers were busy at once.
* Read pacing: the read-ahead allowance follows the latest copy-0 burst whose first beat
  follows an idle R cycle, lowered by any later burst that took less and raised by the wait of a
  burst while R is idle, so while R is saturated it can fall but not rise, with a memory whose
  latency varies from burst to burst it varies with it (no averaging), and a memory that queues
  the engine's reads inside itself with R idle counts that queueing as latency; its cap
  (``AXI_MAX_RD`` bursts) is above copy 0's reorder-buffer list cap (11 bursts in enterprise), so
  at memory latencies beyond what 11 bursts cover the reads outstanding set the rate; only read
  latencies of 2, 64 and 128 cycles are measured (``DecPerfTest``, ``DecPerfLat64Test``,
  ``DecPerfLat128Test``), and a rise from 2 to 128 between two jobs (``DecPerfLatRiseTest``,
  ``EncPerfLatRiseTest``); the smallest margin is RS(255,239) at 2 cycles, 14.85 B/cycle against
  14. A fixed allowance (``PACE_CTRL.FIXED``) larger than
  needed lets data queue inside the engine: at 128 cycles with the cap, the worst latency of a
  64-codeword job was 69 cycles (measured once with a local test, not in the suite).
* Monitor tests: counter saturation is proved (``make formal``, the counter bank at narrow
  widths) but not simulated, and holds at the shipped widths by reasoning only; no test drops a
  trace event in boot (its event rates never produce a drop); stall counters other than
  STALL_WRITE are checked exactly only when idle, for an isolated codeword and for the halted
  stage; queue occupancy sums are checked between bounds, the maxima exactly.
* Monitor: injection register writes take effect one cycle after the write, through shadow
  registers that change only while no beat waits at the decoder input; the profile constants
  in the debug window are undefined while the profile is not VALID (the specification says so).
* Synthesis timing figures are from the unplaced, unbuffered netlist with ideal clocks (``make
  synth``); paths from the reset synchronizers are reported apart. Hold at the fast corner is
  negative there: -51.9 ps at the queue manager's prefetch macro data input (enterprise, release
  1.0 design), -42.5 ps at the codeword buffer's macro address input (boot, present design),
  -1.1 ps at the interrupt synchronizer; -2.1 ps at the slow corner (enterprise, release 1.0
  design, prefetch macro); -45 ps at the codeword buffer's errata RAM write address, -51.7 ps at
  the Chien search's flag FIFO read address and -17.9 ps at the monitor's trace RAM data input
  (enterprise, each unit synthesized alone, ``make synth UNIT=...``): direct flop-to-macro paths
  left to the layout's hold repair (run on the boot units that were laid out, above).
* Enterprise synthesis takes about 90 minutes of wall time (the present design: 81 minutes of
  synthesis and timing; mostly single-threaded): the encoder's 16 x 32 matrix of
  variable multipliers is one module of about 175,000 cells that no hierarchy setting splits.
* Gate level: the gate-level tests have no bound checkers and run with zero-delay cell models.
  They start from X since the profile constant engine's step counters were given a reset (its
  load of the series index's bit 0 gave the same value for either value of the register but X
  while it was X, so the shipped profiles' state became X after reset in the four-state
  simulation). Another register without reset could show the same pattern after a later
  synthesis; ``make gate`` (from X) would then fail, not pass silently.
* Layout: the flow warns (STA-1111) that the platform's fast-corner library of simple cells is
  another release than the slow-corner one, and some arcs of HAxp5 and XNOR2 are missing from
  one of them; this comes from the platform as installed, not from the project's settings.
* Coverage: the figures include the cycles before the first synchronized reset, which start
  from random state.
* Test environment: ``AbortSolverHaltTest`` places the codeword in its solver from the
  specification's latencies (solver, Chien search, trace tap) counted from an idle engine, and
  aims its abort with a register write of fixed duration (register clock at the core rate); a
  design whose latencies differ from the specification's would make its window wrong.
* Data mover: the completion channel's instance of the write channel is built for one burst per
  entry (16-byte entries at 16-byte aligned addresses, checked at elaboration by its burst
  parameters); no assertion checks it in simulation.
* Test environment: ``RegsW1cStrobeTest`` drives narrow stores through cocotbext-axi's
  internals (its register agent zeroes the lanes that are not strobed), so a cocotbext-axi
  update could break it.
