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

* ``make pnr`` (boot, unit by unit) has not run end to end: of its twelve units, the register
  block, the syndrome computer and the profile unit are laid out and pass (every net routed, no
  DRC violation, setup and hold met at both corners); the codeword buffer routes cleanly and
  meets setup but its hold at the fast corner is -6.1 ps at the RAM macros' address inputs after
  routing (hold repair with the 5 ps margin reached its target before routing; a larger margin
  was not tried on it); the packer and combiner was being laid out when this list was written,
  and the solver bank, encoder, erasure unit, Chien search, queue manager, monitor and data
  mover have not been run. The release needs all twelve.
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
  n-k+1 cycles (only at the bank's pace limit). The degree correction after a cancelled last
  update is exercised by ``KesCancelTest`` only, on random syndromes with one coefficient solved
  for the cancellation (real error patterns give such a tie about once in 2^m); odd iteration
  counts rarely give one.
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
  profile.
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
  negative there: -51.9 ps at the queue manager's prefetch macro data input (enterprise), -41.7
  ps at the codeword buffer's macro address input (boot), -1.1 ps at the interrupt
  synchronizer; -2.1 ps at the slow corner (enterprise, prefetch macro); direct flop-to-macro
  paths left to the layout's hold repair (run on the boot units that were laid out, above).
* Enterprise synthesis takes about 67 minutes of wall time (single-threaded, mostly ABC): the
  encoder's 16 x 32 matrix of variable multipliers is one module of about 175,000 cells that no
  hierarchy setting splits.
* Gate level: started from X, the top-level tests on the boot netlist stop on X-pessimism of
  the cell models: synthesis folded the hold paths of two registers without reset (the Chien
  search's root count accumulator and the profile generator's root index) into gates whose
  output does not depend on the register but is X while it is, so those registers never leave
  X in four-state simulation; ``make gate`` therefore runs the top-level tests from a random
  power-up state (as the RTL benches do), and only the reset test from X. The gate-level tests
  have no bound checkers and zero-delay cell models.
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
