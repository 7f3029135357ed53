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

Missed targets
--------------

* RS(255,239) latency from a codeword's last data R handshake to the W handshake carrying its
  first byte (target at most 48 cycles), ``make test``, bench ``top_enterprise_perf``, test
  ``DecPerfTest``: 48 cycles for an isolated codeword (met), 51 for the worst of 64 (missed).
  The 64-codeword figure varies between 48 and 51 with the read pacing's backlog of up to four
  codewords. Two attempts were made (the Chien decision on time; the solver's last iteration
  into the bank register, the early AW, the one-stage byte packer, the read pacing; then the
  monitor's injection folded into the next registers). The AXI write channel carries about
  16.45 beats per codeword (data and status records) against 16 read beats, so the read pacing's
  backlog sets the worst figure; a tighter pacing limit was measured with the same bench (three
  and three and a half codewords instead of four): worst 50 and 51 cycles, with the decode rate
  falling to 11.0 and 13.2 B/cycle, below its target, so the limit stays at four.

Unbuilt features and checks
---------------------------

* ``make pnr`` (boot, unit by unit) is written but has not run end to end: of its twelve units
  only the syndrome computer has been laid out (it passes: every net routed, no DRC violation,
  setup and hold met at both corners, hold +0.4 ps at the fast corner); the profile unit's
  layout did not finish in the time available; the other ten have not been run. ``make gate``
  (the boot netlist's reset test in Icarus) passes; the cocotb top-level test on the netlist
  that the release needs has not been run.
* Two of the thirty mutants (c04, c05) are waived with an argument, not proved: each depends on
  other units' behaviour, which an equivalence check of the one module cannot see (the table's
  notes give the arguments).

Known weaknesses
----------------

* Queue abort and job errors: codewords already past the packer when their job fails are not
  flagged discard; they pass the decode pipeline and the write engine drops them, so they
  still take pipeline time from other queues' codewords; by reading of the design (not
  measured), they are also counted as decoded codewords and traced as codeword decisions.
* Abort done and the CQ error state both raise ERR_CAUSE.JOB; there is no cause bit of their
  own.
* A core-domain reset shorter than three reg_clk cycles may be missed by the register block's
  crossing (the access is then answered as without a reset).
* A descriptor fetch burst can wait for a free reorder-buffer slot while the write channel is
  stopped (the slots are shared by all read streams, as the architecture specifies).
* Solver: an e = 0 codeword loaded in the cycle of the previous codeword's last iteration takes
  n-k+1 cycles (only at the bank's pace limit).
* Monitor: the first-read trace event marks the copy-0 command handshake into the read engine,
  not the AR; entries of different event types may reach the trace RAM out of timestamp order;
  the halt capture rings take about 10k flops in the enterprise configuration; while a halt is
  armed each codeword's release waits about one cycle for its decision.
* RAM wrappers: the read-valid register of the macro arrangement is not reset (the wrappers have
  no reset port); a read and a write of the same address in one cycle is undefined at the
  macros (no user does this).
* Queue manager: dispatch runs at most once every three cycles; a one-codeword job holds its
  slot from grant until its completion entry is written.
* Codeword buffer: one-row codewords are released at one every two cycles; the errata store is
  a second RAM of twice the longest codeword.
* Test environment: the memory model writes one burst at a time; AxiRam queues two ARs unless a
  test raises it, so the read-busy figure of ``DecPerfTest`` is measured with two; the
  random-error test uses rings that do not wrap; the paired-solver test cannot observe that
  both solvers were busy at once.
* Read pacing: the count of copy-0 beats read and not yet written may drift by up to a beat per
  misaligned job until a 64-cycle pause in data writes; a W stall longer than 64 cycles turns
  pacing off until the data drain; the limit is fixed at four codewords of the last promised
  profile; the pacing compare now feeds the read scheduler's request path, which has not been
  timed (the enterprise timing figures are of the design before it).
* Monitor tests: counter saturation is proved (``make formal``, the counter bank at narrow
  widths) but not simulated, and holds at the shipped widths by reasoning only; no test drops a
  trace event in boot (its event rates never produce a drop); stall counters other than
  STALL_WRITE are checked exactly only when idle, for an isolated codeword and for the halted
  stage; queue occupancy sums are checked between bounds, the maxima exactly.
* Monitor: injection register writes take effect one cycle after the write, through shadow
  registers that change only while no beat waits at the decoder input; the profile constants
  in the debug window are undefined while the profile is not VALID (the specification says so).
* Timing figures are from the unplaced, unbuffered netlist with ideal clocks (``make synth``);
  paths from the reset synchronizers are reported apart. Hold at the fast corner is negative
  there: -51.9 ps at the queue manager's prefetch macro data input (enterprise), -42.5 ps at the
  codeword buffer's macro address input (boot), -1.1 ps at the interrupt synchronizer; -2.1 ps
  at the slow corner (enterprise, prefetch macro); direct flop-to-macro paths left to the
  layout's hold repair, which has run only on the syndrome unit so far.
* Enterprise synthesis takes about two hours of wall time (1.5 CPU-hours, single-threaded,
  mostly ABC): the encoder's 16 x 32 matrix of variable multipliers is one module of about
  130,000 gates that no hierarchy setting splits.
* Coverage: the figures include the cycles before the first synchronized reset, which start
  from random state.
* Test environment: ``RegsW1cStrobeTest`` drives narrow stores through cocotbext-axi's
  internals (its register agent zeroes the lanes that are not strobed), so a cocotbext-axi
  update could break it.
