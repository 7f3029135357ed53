Known issues
============

Each failing test, missed target, unbuilt feature and known weakness, a line and a reason each.
Test names are those printed by ``make test``; the failing ones are also listed in
``dv/known_failures.txt`` so that they are reported without failing the run.

Failing tests
-------------

* ``top_boot_traffic.MultiQueueTest``, ``top_enterprise_traffic.MultiQueueTest``: the
  weighted round-robin share is off by more than one round while every queue has work (boot,
  weights 1 and 3: queue 0 got 5 of the first 8 dispatches). Not yet analysed: the arbiter
  cell passes its own share tests, so the queue manager's eligibility (a prefetched descriptor
  present) dropping between dispatches is suspected, as a requester that drops its request
  loses its turn.

Missed targets
--------------

* RS(255,239) latency from a codeword's last data R handshake to the W handshake carrying its
  first byte (target at most 48 cycles): 53 cycles for an isolated codeword and 74 for the worst
  codeword of a 64-codeword job (``make test``, bench ``top_enterprise_perf``, test
  ``DecPerfTest``). Isolated: the packer's last beat reaches the syndrome input at +5 (budget
  3), the solver bank takes n-k+2 = 18 cycles (budget 16) and the output path from the buffer
  to the W handshake takes 7 cycles (budget 3). Over a long job the W channel is the
  bottleneck: each codeword needs 255 data bytes plus its 8-byte status record, 16.4 beats of
  16 bytes, against one codeword read every 16 cycles, so the write side falls behind by about
  0.4 cycles per codeword and the status-record bursts add steps of up to 16 cycles.

Unbuilt features
----------------

* Debug and performance monitor (``ers_dbg``): not built; the monitor range and the debug
  window answer SLVERR, no counters, trace, injection or halt; irq_halt never rises.
* RAM wrappers map to behavioural arrays only; the mapping of arrays over 4,096 bits to the
  platform's macros for the layout flow is not written, so ``make pnr`` and ``make synth`` do
  not exist yet, and no stage has been timed at the top level.
* Coverage, formal and mutant targets are not set up: not every unit runs at the top level yet
  (the monitor is missing).
* Queue abort: an abort does not cut short a job that already has AXI traffic (it completes as
  aborted after its traffic); the commands of a failed or aborted job are all issued and the
  data mover turns them into no traffic; the abort needs software to keep consuming the CQ.
* AXI errors: a completion entry whose own write gets an error response counts as landed and
  is not retried. The cut-short path for a codeword ended early by a read error (dummy beats
  flagged discard) is not exercised by any test.
* Top-level tests for erasure bitmaps, punctured codes, three-read combining, AXI error
  injection, queue abort and profile rewrite with jobs in flight are not written yet; the
  units' own benches cover erasures and punctured positions in the syndrome, erasure, solver
  and Chien search units only.

Known weaknesses
----------------

* Register block: a core-domain reset during a register access in flight loses that access's
  response and hangs the AXI4-Lite port until reg_clk is reset too; both resets are expected
  together.
* Queue manager: dispatch runs at most once every three cycles; a job held at dispatch by a
  computing profile stalls dispatch for every queue; a one-codeword job holds its slot from
  grant until its completion entry is written; coalescing state is cleared only by a CQ_SIZE
  write.
* Solver: with erasures (e > 0) the solver needs up to L+e-1 cycles beyond n-k-e+2, because the
  evaluator contract of the locator interface is stated on the plain syndromes, which the
  solver recovers from the modified ones by a systolic division. The RS(255,239) worst case
  (one erasure, failing codeword) takes exactly the 32 cycles per solver that two solvers allow
  at full rate; profiles with n-k above 16 at a 16-cycle codeword pace do not keep up.
* Codeword buffer: one-row codewords are released at one every two cycles; the errata store is
  a second RAM of twice the longest codeword.
