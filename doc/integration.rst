Integration guide
=================

Deliverables
------------

* ``rtl/`` the design: ``rtl/ers.f`` lists every source in compile order; ``rtl/cfg/enterprise.f``
  and ``rtl/cfg/boot.f`` add the parameters of the two shipped configurations of release 1.0,
  ``rtl/cfg/wide.f`` those of the wide configuration (next release; section "Wide
  configuration" below).
* ``dv/`` the testbench (not needed for integration), ``sw/`` the register header and a small
  driver, ``syn/`` and ``lint/`` the flow settings.

Top level
---------

``ers_top`` has flat ports only:

==================  =========  =================================================================
port group          clock      notes
==================  =========  =================================================================
reg_clk, reg_rst_n  -          register clock (100 MHz) and its active-low reset
s_axil_*            reg_clk    AXI4-Lite subordinate, 32-bit data, 16-bit byte address; PROT
                               accepted and ignored; SLVERR for unmapped or refused accesses
irq_cq[N_QUEUES]    reg_clk    level, per queue completion interrupt
irq_error           reg_clk    level, error interrupt (``ERR_CAUSE``)
irq_halt            reg_clk    level, debug-halt interrupt
core_clk,           -          core clock (500 MHz) and its active-low reset
core_rst_n
m_axi_*             core_clk   AXI4 manager: ``AXI_DW`` data, 64-bit address, 4-bit ID, INCR
                               bursts of up to 16 beats, never across 4 KB; CACHE 0011, PROT 000,
                               LOCK 0
==================  =========  =================================================================

The two clocks are asynchronous to each other, at any ratio of their frequencies; every crossing
is inside ``ers_regs`` through the common synchronizer cells (``ers_sync2``,
``ers_cdc_handshake``, ``ers_rst_sync``). At 500 and 100 MHz, the synthesis before placement of
boot and of enterprise (the present design) has positive setup slack at
both clocks (``make synth``; hold is left to the layout's repair), and the boot layout's fifteen
pieces and their assembly meet both clocks at both corners (README, "What works now (release
1.0 scope)", layout table).
Each reset input is synchronized in its own domain; assert both resets together, for at least
three cycles of the slower clock. Either reset may also be asserted alone, for at least three
cycles of the slower clock, with the outcome that the register block's chapter gives. After
``reg_rst_n`` rises, raise no AXI4-Lite VALID before the second rising ``reg_clk`` edge with
``reg_rst_n`` high.

Wide configuration
------------------

A feature of the next release: ``rtl/cfg/wide.f`` sets ``P = 32``, ``T_MAX = 16``,
``N_QUEUES = 8``, ``N_SOLVERS = 4``, ``N_SLOTS = 8``, ``AXI_DW = 256``, ``AXI_MAX_RD = 16``,
``AXI_MAX_WR = 8``, ``N_PROFILES = 8`` and ``TRACE_DEPTH = 1024`` on the same ``ers_top``. The
ports are those of the table above with ``m_axi_wdata`` and ``m_axi_rdata`` 256 bits wide and
``m_axi_wstrb`` 32 bits; ``irq_cq`` has eight bits. AWSIZE and ARSIZE are 5 (32-byte beats);
bursts are up to 16 beats (512 bytes) and never cross 4 KB, as in the other configurations. A
descriptor is one beat; a completion entry is half a beat, written with the strobes of its 16
bytes. ``CONFIG0`` and ``CONFIG1`` report the parameters, so software finds the configuration
(``sw/ers_drv.c`` reads them).

Macros (ASAP7 platform, through the RAM wrappers; the architecture's "RAMs and macros" gives
each RAM's shape): register-file macros ``fakeregfile_128x64`` for the read reorder buffer, the
codeword buffer and the errata store, ``fakeregfile_32x46`` for the data write burst buffer and
the descriptor prefetch, and the single-port ``fakeram7_256x32`` for the trace buffer, as in the
enterprise configuration; ``syn/config.mk`` lists the macros' LEF and Liberty files for every
configuration. The unit synthesis of each unit at these parameters (``make synth CONFIG=wide
UNIT=<module>``) and its figures are in the README ("Next-release features landed"); the whole
top has not been synthesized in this configuration (known-issues list).

Bring-up
--------

1. Release both resets; after ``reg_rst_n`` rises, raise no AXI4-Lite VALID before the second
   rising ``reg_clk`` edge with ``reg_rst_n`` high. The shipped profiles are computed after
   reset: wait until their ``PROF_STATE`` reads valid.
2. Program further profiles (``FIELD``, ``N``, ``K``, ``FCR``, ``PUNCT``, then ``COMMIT``) and
   wait for valid.
3. Per queue: SQ and CQ base and size, ``ADDR_EXT``, ``WEIGHT``, ``COAL``, then ``Q_CTRL.ENABLE``.
4. Set ``CTRL.ENABLE``; enable interrupts in ``IRQ_ENABLE`` and ``CQ_IRQ_ENABLE``.
5. Write descriptors into the SQ ring and the new tail into ``SQ_TAIL``; consume completion
   entries by their phase bit and return them with ``CQ_HEAD``.

See ``sw/ers_regs.h`` and ``sw/ers_drv.c`` for the same sequence in C.

Layout (make pnr)
-----------------

``make pnr`` runs outside the per-landing CI and needs the OpenROAD flow in ``$FLOW_HOME``. It
takes the smallest shipped configuration (boot), which synthesizes to about 330,000 cells, and
lays it out in pieces, each unit and the top's own logic alone:

1. The flow's synthesis of the whole top (the same run as ``make synth CONFIG=boot``), which
   keeps each unit a module of its own. The flow reruns its synthesis when a source or a
   library changes; the target also clears the synthesis results first when the parameter set,
   the source list, ``syn/config.mk`` or the synthesis hook changed (their sha256 and the
   sources', kept beside the results as ``inputs.sha256``, differs), so that no stale netlist
   is laid out. The synthesis keeps no source positions (``SYNTH_REPEATABLE_BUILD``): two runs
   of the boot synthesis of one design give the same netlist, byte for byte (its sha256 below),
   also when its RTL differs in comments and line positions only.
2. For each piece of ``PNR_UNITS``, in the order listed there (``ers_cbuf_arb``, ``ers_regs``,
   ``ers_top``, ``ers_syn``, ``ers_prof``, ``ers_kes_bank``, ``ers_cbuf``, ``ers_rc``,
   ``ers_enc``, ``ers_era``, ``ers_rbd``, ``ers_qm``, ``ers_dbg``, ``ers_csee``, ``ers_dm``; the
   boot configuration has one solver, so the solver bank is laid out once): the target empties
   the piece's folder and writes the stamp ``run.stamp`` and the sha256 of the whole top's
   netlist (``netlist.sha256``) there; ``syn/pnr/unit.tcl`` takes the unit's module, with the
   configuration's parameters, out of that netlist, or for ``ers_top`` the top's own logic
   with every unit cut out (the top's piece, below); the stock flow lays the piece out from the one
   ``syn/config.mk`` (``UNIT`` selects the design) and the one ``syn/ers.sdc``, through
   floorplan, placement, clock tree, global and detailed routing and the final report. The
   flow runs one piece at a time on ``PNR_JOBS`` cores (default 2); a piece whose layout does
   not finish is reported and the next one starts.
3. ``syn/pnr/summary.py`` reads each piece's final reports (``6_ers_pnr.rpt``, written by the
   final-report hook ``syn/pnr/final_report.tcl``, the router's ``5_route_drc.rpt`` and its
   own count of violations in the flow's metrics) and the flow's exit status (``flow.rc``,
   which the target writes), and passes a piece only when its cut and its flow ended with
   status 0, with every signal net routed, no detailed-router DRC violation by either count,
   no negative setup or hold slack at the slow (WC) or the fast (BC) corner, no violation of
   the library's slew, capacitance or fanout limits, and an empty constraint check of OpenSTA
   (no unclocked register or latch pin, port without an input or output delay, unconstrained
   endpoint or combinational loop); it prints each piece's clock latency (OpenSTA's
   ``report_clock_latency``: the latest arrival of each clock at the piece's flops, the
   insertion delay that the assembled tree must match). A piece without the stamp, or
   with a report missing, older than the stamp or short of a section, fails; so does the
   run when its pieces leave out ``ers_top`` or a unit cut out of it (``units.txt`` in the
   top's piece folder, written by ``syn/pnr/unit.tcl``, lists them; a ``PNR_UNITS`` given on
   the command line that lacks a piece). The slacks are written unrounded, so that a slack
   just below zero fails. The summary prints the netlist's sha256 and fails a piece without
   its ``netlist.sha256``, and the run when the pieces' hashes and the budget file's
   (``# netlist sha256`` line) differ: a sign-off that spans several runs of the target, a
   few pieces each, holds only for pieces of one netlist.
4. The assembly check (below): the assembled design timed from the laid-out pieces.
5. ``make gate``: the gate-level tests of the boot netlist (below).

The clocks are those of the top: core_clk at 500 MHz, reg_clk at 100 MHz. A unit has its core
clock on port ``clk``; only the register block has both clocks, so the other units skip the
reg_clk constraints (the SDC says why). The ports of ``ers_top`` have an input or output delay
of 30 % of their clock's period outside.

The unit pins have budgets taken from the timing of the whole top. After the synthesis,
``syn/pnr/budget.tcl`` times the whole top's netlist with ``syn/ers.sdc`` (ideal clocks, the slow
corner) and gives every pin p of every unit, but its clock pins, a due time t(p) after the
edge of the pin's clock: t(p) = G + rho * a(p) + W * c(p) + F * f(p). a(p) is the latest
arrival (the worse of rise and fall) at the cell pin that drives p's net in the whole top.
G = 120 ps is the launching piece's allowance for what its layout adds to every launch (its
flop's clock against the piece's reference flop, below, its clock-to-Q under the real load,
its wire and buffers to the pin; a flop's output in the laid-out data mover took about 200 ps
from its clock pin, against about 100 ps in the whole top before layout). rho would let the
logic of every piece grow in proportion; it is 1, so the allowances are all additive and a
piece's logic grows in its layout within the slack its paths have beyond them. c(p) is the
number of times the paths to p cross ``ers_top`` from unit to unit: 0 at an output that the
unit's flops launch, at an input 1 plus the largest c of the unit outputs that reach it
through ``ers_top`` (a wire, or the top's own logic), at an output that inputs of its unit
reach through the unit's logic (a feedthrough) the largest c of those inputs; it is counted
on the netlist's timing graph. W = 100 ps is the allowance at each crossing for the wire
between the units and the buffers and the top's own logic on it, which the whole top before
layout does not have. f(p) is the number of units that the paths to p pass
through from an input to an output (c - 1 at an input, c at an output), and F = 50 ps each
one's allowance for its own boundary: a piece sees a BUFx2 driving its inputs and 2 fF on its
outputs, which lengthen a feedthrough's short path (the monitor's release gate: its lane and
context fields) past any share of the whole top's delay. A pin that only a constant reaches
counts as valid at the edge (a = 0). The budget file (``budget.txt`` in the pnr folder) holds
a line per pin; the piece that drives the pin has the output delay period - 50 ps - t(p) there,
the piece that receives it the input delay t(p), and the top's piece has the same t at its
port ``u_<unit>.<pin>``, so that the two sides of every boundary add up to the period and the
clock uncertainty (50 ps) is counted once along a path, at the flop that captures the data. Each
pin's capture margin is r(p) - t(p), r(p) the whole top's required time at the driving pin:
every path from p meets its capture when every piece meets its budgets. The step fails if a
pin has no budget or a margin below zero, and the target stops; its report (``budget.rpt``)
lists each pin's a, c, r and margin. The reset pins are pins of their clock as any other (the
register block's reg_rst on reg_clk, the others on core_clk): the reset is timed as every
other path (the reset inputs of ``ers_top`` too: they reach their synchronizers through no
other logic), and the only exceptions are the limits on the crossings between the clocks. The
minimum delays are those of the fastest launch, a flop's clock-to-Q at the fast corner (32 ps):
every input's data changes no earlier than that, and every output's hold check demands that
launch and no more (its minimum output delay is the clock uncertainty less the launch), so
that hold is checked across every boundary once, at the flop that captures the data, with the
uncertainty.

A piece's unit pins take their clock's edge at the clock pin of one of its own flops, its
reference flop (the first register by name, ``-reference_pin``): before the clock tree the
edge there is the port's edge; once the piece's own tree is built the pins follow its
insertion delay, and the skew of its other flops against the reference flop is timed in the
piece. What the budgets assume: that the clock tree of the assembled design reaches the
reference flops of all pieces at one time, as a tree that balances each piece's insertion
delay would. No piece builds that tree (the top's piece leaves the units' clock pins out); the
one clock uncertainty at each capture is all the room for its error and the clock's jitter.
In the top's piece the ports of ``ers_top`` take the edge at its reference flop too: the
budgets assume that the logic outside the engine is clocked by the assembled tree at that same
time, so that its ports and its unit pins are timed on one edge (the whole top before layout,
with ideal clocks, times them from the clock port). Every piece sees a BUFx2 driving its
inputs and 2 fF on its outputs. Parasitics come from the platform's one set of layer RC values
(the same at both corners), and the RAM macros have one Liberty view, read at both corners.
The AXI4-Lite, interrupt and register-reset pins of the register block are on reg_clk, all
others on core_clk. ``make pnr`` fails unless every piece, the assembly check and the
gate-level tests pass. A piece takes about an hour per 30,000 cells; run the target in
the background. ``make synth UNIT=<module>`` (a unit synthesized on its own, no budget file)
gives every port of the unit 30 % of its clock's period outside instead.

The top's piece (``ERS_UNIT=ers_top``) holds the top's own cells and the nets that reach them:
the two reset synchronizers and their outputs to every unit's reset pin, the decode and
syndrome forks (the valid and ready of each branch), and the OR of the RAM parity reports
into the error events. A net of ``ers_top`` with no cell of the top on it (a wire from one
unit to others, such as the profile table's broadcast, the forked streams' payload or the
concatenation of the parity reports, or a wire between a port of ``ers_top`` and a unit) is
a wire of the assembly: no piece lays it out, and it is timed by the budgets alone. The
budget of the unit input that it reaches allots it W (an input fed by a port of ``ers_top``
has t = G + the port's 30 % + W); a unit output that drives a port of ``ers_top`` has no W
(c = 0): its capture margin against the port's 30 % covers the wire (937.3 ps at the least
on the present boot netlist, the data mover's ``m_axi_wdata``), and the unit's piece times the
path from its flops to the pin. The top's piece keeps, of the ports of ``ers_top``, those on the
nets of its cells (the clocks and the resets); the SDC gives them the 30 % as in the whole
top. Each unit pin on a net of the top's cells is a port ``u_<unit>.<pin>``, a bus whole: the
bits of such a bus that are wires stay in the piece with every port on their nets, a buffer
between two ports (the error events' other bits, and each unit's copy of the parity reports,
whose nets the OR reads). A constant on a unit pin would get a tie cell and stay in the piece
(the tie cell is a cell of the top, which the assembly needs placed); the present netlist has
none. The units' clock pins are left out. On the present boot netlist the piece has 82 port
bits and 92 cells (46 of the top's own and 46 buffers between ports, 10.4 um2);
``syn/config.mk`` gives it a core of 25 % utilization, about 6.5 um a side, so that its pins
lie within the die's width (about 8.5 um) of every cell. Its pins still say nothing of where
the units are: the budgets' W, not this layout, stands for the wires of the assembly.

Settings of ``syn/config.mk`` that hold for one piece only: the top's piece has a core of 25 %
utilization (above); the codeword buffer's hold repair aims 15 ps above zero and may use the
platform's HB4xp67 hold buffer; the errata merge's piece takes a second hold repair after the
clock tree step (``syn/pnr/cts_hold.tcl``, the flow's hook ``POST_CTS_TCL``: 12 ps above zero,
buffers up to 40 % of its instances), because its holding registers lose about 6 ps of hold
slack at the fast corner in the detailed route and the flow's own repair to 12 ps stops at its
buffer limit; ``syn/config.mk`` gives the figures of each.

What has been run with these constraints: the budget step on the boot netlist of the whole
top's synthesis (sha256 de0245b6...03f5): every pin has a budget and the smallest capture
margin is 63.2 ps (the data mover's ``dec_in.valid``, through the monitor's release gate); the
pieces laid out from that netlist are in the README's layout table ("What works now (release
1.0 scope)").

The assembly check, ``syn/pnr/assembly.tcl`` (OpenSTA, ``sta -no_init -exit``; ``make pnr`` runs
it after the summary, its log in ``assembly/`` of the pnr folder, and fails unless it passes),
times the assembled boot design at both corners with the whole top's
``syn/ers.sdc`` and propagated clocks: each piece whose ``flow.rc`` holds 0 enters with its routed
netlist and parasitics (``6_final.v``, ``6_final.spef`` at its instance; the top's piece replaces
the whole top's own cells), the others as synthesized (no parasitics, no clock tree). What it
does not model: the wires between pieces have no parasitics (a star of zero resistors, or of
``ERS_WIRE_R`` ohm and ``ERS_WIRE_C`` fF, joins each net's parts in the pieces and its other
pins into one network; where the pieces lie is not known; a net that an assignment inside a
piece joins to another, a port driven straight by a port, is one net with one star, so the
wire through the piece counts only as far as the piece's parasitics have it, and a net that a
piece ties to a constant has no wire), coupling capacitances are grounded,
and the assembled clock tree is a model: at each corner each clock port's wire to a laid-out
piece gets minus the piece's insertion delay at its reference flop, so that all reference flops
take the late clock edge at one time, as the budgets assume, the time from which
``syn/ers.sdc`` times the ports of ``ers_top``. It reports the worst setup and hold slack per
corner, the worst path into each laid-out piece, the worst paths between pieces, and for the
worst setup paths each unit pin crossed against its budget; its last line is ``PASS`` only with
every piece laid out and no negative slack, ``FAIL`` with a negative slack, ``INCOMPLETE`` with
a piece not laid out, and ``ERROR`` where a file or check fails or a net's parasitics miss a
load. Run on the present boot netlist with all fifteen pieces laid out (above; about 5
minutes), it passes: insertion delays at the reference flops 53.1 (``ers_top``) to 248.0 ps
(``ers_dm``) at the slow corner, 25.9 to 140.9 ps at the fast; worst setup slack 72.5 ps at the
slow corner (inside ``ers_cbuf``, a RAM macro's data input) and 896.6 ps at the fast (a port of
``ers_top`` into ``ers_dm``); worst hold slack 41.1 ps at the slow corner (the reset input into
its synchronizer) and 0.6 ps at the fast (inside ``ers_dbg``); between pieces the worst setup
slack is 307.6 ps (``ers_prof`` to ``ers_qm``) and the worst hold slack 13.1 ps at the fast
corner (the same reset input).

Gate-level tests (make gate)
----------------------------

``make gate`` simulates the boot netlist of the flow's synthesis (``PNR_NETLIST``, where ``make
pnr`` writes it) in Icarus, with the platform's RVT cell models and ``empty.v`` read from
``$FLOW_HOME`` and simulation views of the RAM macros (``dv/gate/fake*.sv``) on the behavioural
models of ``rtl/common``. It runs two tests, both even if the first fails, and ends with one
line ``gate: PASS`` or ``gate: FAIL``, naming each test's result and the wall time; a missing
netlist, cell model, tool or result line is a failure.

1. The reset test (``dv/gate/tb_gate_reset.sv``). Every register starts at X; the test checks
   that the start is unknown, applies both resets, and then checks that every control output
   of ``ers_top`` (the AXI4 and AXI4-Lite valid and ready outputs and the interrupts) is 0 or
   1 on each core-clock cycle for 400 cycles.
2. The top-level tests of ``GATE_TESTS`` (default ``tests.test_dec_single``, 13
   single-codeword RS(255,247) decode jobs with 0 to t errors, errors at both ends and t+1
   errors, and ``tests.test_enc_single``, 12 single-codeword encode jobs) through
   ``dv/gate/run_gate.py``: cocotb and the pyuvm environment of the RTL benches drive the
   netlist's ports, with the seed of the boot top-level benches, so the jobs are those of the
   RTL run; the scoreboard checks every destination byte, status record and completion entry
   against the model, and the end checks (no AXI transaction open, engine idle, whole memory
   as expected) run as at RTL. The netlist starts from X (``GATE_START=x``, the default): every
   flip-flop and RAM word is X until reset or its first write. ``GATE_START=random`` starts it
   from a random power-up state instead (``dv/gate/gate_init.py`` gives every flip-flop of the
   netlist, the state net of its cell model, and every word of the RAM views a value drawn from
   the seed, as the RTL benches start from Verilator's random initial state).

X start: in the four-state simulation the synthesized logic keeps registers without reset at
X, and the flow's optimisation turns a hold or load multiplexer into forms such as AND(q, NOT q)
or NOR(q, NOT q), which are the same for either value of q in hardware but X for an X q. The
control registers that showed this in a gate-level run have a reset (the Chien search's root
count, the profile generator's root index, the profile constant engine's step counters and the
write engine's beat count of the burst being read), and the top-level tests pass from X on the
present boot netlist (5,615 core cycles); other control registers without a reset (known-issues
list) do not show it on this netlist, and a later synthesis could map one of them so.

Not covered: the bound SystemVerilog checkers (protocol checkers on the ports of ``ers_top``,
each unit's checker) cannot bind into a netlist, so the top-level test runs without them and
relies on the scoreboard, the AXI4 monitor and the end checks; timing is not simulated (the
cell models run with zero delay, their specify blocks ignored; timing is the layout's static
timing analysis); the RAM macros are simulated by behavioural views, not by models from the
platform; the test runs in the core and register clocks' nominal ratio only.

What has been run on the present boot netlist (the whole-top boot synthesis of ``make
pnr``'s first step): ``make gate`` (from X) passed in 846 s of wall time: the reset test (14
control outputs known for 400 core cycles after reset) and both top-level tests from X (5,615
core cycles). ``make gate GATE_START=random`` has not been run on this netlist. Verilator is
not used for the top-level tests: it had not finished reading a boot netlist of 248,504 cells
after 30 minutes.

Continuous integration
----------------------

``.ci/run`` installs what the checks use and runs the test command of the README ("Build and
test"), ``make lint elab formal test coverage mutants``, whose targets run one after another.
CI's limit is 120 minutes, and a CI machine may have two cores; the aim is at most 90 minutes
there.

Two-core figure of the present suite of 441 test cases: a clean clone with an empty HOME, the
whole run pinned to two cores of an otherwise idle eight-core machine (``taskset -c 0,1``),
passed in 39 minutes 4 s of wall time (2,344 s; ``make mutants`` 660 s of it), with the run-time
cuts below. Earlier figures, of smaller suites:

Two-core figure of a suite of 404 test cases (the wide configuration included), without the
run-time cuts below (lint, elab and formal before the test run): a clean clone with an empty
HOME, the whole run pinned to two cores (``taskset -c 6,7``), took 90 minutes 43 s of wall time
(5,443 s; 9,427 s of user and 710 s of system CPU time, 186 % of one core). In order, from the
times of its log and build files:

============================== ======== ====================================================
Step                           Wall     What ran
============================== ======== ====================================================
packages, tool check           13 s     ``apt-get``, ``command -v`` of each tool
``make lint``                  227 s    Verilator and slang on three configurations, Verible
``make elab``                  293 s    Yosys on three configurations (wide 167 s)
``make formal``                37 s     the SymbiYosys tasks and ``tb_fv`` in Verilator
venv                           36 s     ``pip install -r dv/requirements.txt``
``make test``                  3,317 s  404 test cases: 399 passed, 5 known failures
``make coverage``              8 s      lines 99.2 %, branches 98.1 %, 92 cover points
``make mutants``               1,507 s  27 killed, 1 proved equivalent (eqy), 2 waived
============================== ======== ====================================================

Inside ``make test``, two at a time: the top-level builds took 1,072 s (wide), 713 s
(enterprise) and 245 s (boot) of wall time, the wide unit builds 67 to 432 s, the longest bench
``top_enterprise_errors`` 210 s; both workers were busy until the last unit bench ended, 1 s
before the summary. These figures are ``dv/run.py``'s ``EXPECTED_S``. Inside
``make mutants``: the eqy proof 222 s, the enterprise mutant 244 s, a boot top-level mutant 46
to 270 s, a unit one 9 to 48 s.

A suite of 333 test cases, without the wide configuration, took 80 minutes pinned to two
cores (lint 81 s, elab 106 s, formal 46 s, ``make test`` 2,698 s, ``make mutants`` 1,841 s);
the 404-case suite took 36 minutes on eight cores, not pinned.

What shortens the two-core run, every test case, check, bench and mutant unchanged (same RTL,
Verilator options, assertions, seeds, wall-clock limits, and line coverage on every bench that
had it). The figures of this list are CPU time (user and system), not wall time.

* galois' numba code at LLVM ``-O0`` (``NUMBA_OPT=0`` in each simulator process,
  ``dv/run.py``): galois compiles its field arithmetic and Reed-Solomon functions for each field
  on first use in every process, and the first test case of each top-level bench took 30 to 60 s
  for a few microseconds of simulation in the eight-core run. A fresh Python process that builds
  GF(2^8), GF(2^10), RS(255,223) and RS(1023,991) and encodes and decodes one codeword in each
  took 48.7 s of CPU time at numba's default level 3, 37.4 s at 1, 31.3 s at 0 (a codeword's
  decode then 6 ms instead of 3 ms); ``top_wide_errors`` (three test cases) on the wide build
  66.2 s at 3 and 46.6 s at 0, the same cases passed. About 17 benches of ``make test`` and 20
  of the top-level mutants use galois: about 740 s of CPU time, 6 minutes on two cores.
* Builds whose benches simulate for seconds only (``EXPECTED_S``: at most ``SHORT_RUN_S`` = 20
  s for all the build's benches; the era and syndrome units in the three configurations, the
  boot kes unit, the RAM cells) compile the model at ``-O0`` (``OPT_SHORT``), line coverage on as
  before: on copies of the eight-core run's generated C++ (``make`` of the model, two jobs) the
  wide syndrome unit took 139 s of CPU time instead of 187 s, the enterprise era unit 88 s
  instead of 100 s (the runtime library included, which ccache holds in a run); about 140 s of
  CPU time over the eight builds. ``unit_era_boot``'s line coverage data from its ``-O0`` build
  was the same, point for point and count for count, as the eight-core run's from ``-O1``.
* The mutants' quick builds name their sources relative to the build folder: the generated C++
  names the source file in each assertion's message, so with absolute paths 16 of the boot top
  level's 99 compiles differed in every copy. Of the eight-core run's 20 boot top-level mutants,
  11 had the same model header and differ in 3 to 5 generated files from one another;
  the other 9 changed the header (a variable added or removed), which every file includes, and
  compile from scratch. Run one after another (``run_mutants.py -j 1 --only d02 d03``, two such
  mutants of ``top_boot_traffic.DecJobsTest``), the second found 98 of its 99 compiles in
  ccache, 82 with absolute paths; about 15 s of CPU time for each such mutant.
* Tried, not taken: the wide top level's per-cycle code at ``-O0``. Its C++ compile took 591 s
  of CPU time on two jobs; at ``-O1`` about 820 s (five of the root module's 76 per-cycle files
  compiled both ways: 38.1 s at ``-O1``, 12.5 s at ``-O0``), but ``top_wide_main`` then
  simulated in 383 s of CPU time instead of 171 s, more than the compile saves (its 14 cases
  passed on both). ``NUMBA_NUM_THREADS=1`` changed galois' time by less than the noise;
  ``NUMBA_DISABLE_JIT`` made its decode of a codeword take 2 s.
* Checked with these changes: every bench of the boot top level (``dv/run.py --only top_boot``,
  96 test cases: 95 passed, the known failure ``AbortSolverTest``), ``top_wide_errors`` and
  ``top_wide_main`` on the wide build, ``unit_syn_boot``, ``unit_era_boot`` (a short build),
  ``unit_rbd_boot`` (its known failure reported, the run passing), and the mutants c06, c13, d02
  and d03, each killed as before.

Already in place: a build folder is built once, by its first bench, under that bench's
wall-clock limit, and the benches on it run side by side; builds and runs start longest
expected first (``EXPECTED_S``), so that the top-level builds start at once and the short unit
benches fill the end. A build that fails fails its bench and the next bench of the build builds
again (after a time-out from an empty folder). The number of benches at once and the C++
compile's ``make -j`` (at most 4) come from the CPU affinity (``os.sched_getaffinity``;
``nproc`` in the Makefile). The model's per-cycle code is compiled at ``-O1`` instead of
Verilator's default ``-Os`` (about a fifth less CPU time on the boot top level, simulated as
fast), its construction code at ``-O0``. Every build compiles through ccache (cache in the
build folder), so the Verilator runtime is compiled once a run. The mutants' quick builds
compile the model at ``-O0`` without line coverage (108 s of user CPU time instead of 190 s for
the boot top level; ``DecJobsTest`` simulated in 82 s instead of 51 s), the enterprise mutant
and the eqy proof first.

Measured with these changes: ``.ci/run`` on a clean clone with an empty HOME, pinned to two
cores (``taskset -c 6,7``), on the suite with the wide benches' added cases (420 test cases: 414
passed, 6 known failures of that design), took 85 minutes 42 s of wall time (8,988 s of user and
696 s of system CPU time, 188 % of one core; ``make mutants`` 1,461 s), against 90 minutes 43 s
without them. The estimate from the figures above: of the 10,137 s of CPU time, about 740 s less
for galois, 140 s for the short builds and 150 s for the mutants' shared objects, 1,030 s in
all. The test run and the mutants kept both cores busy, so about half of that, 515 s, comes off
the wall time: about 82 minutes, against 90 minutes 43 s without them. Running lint, elab and
formal beside the first builds would save about 280 s more (one core waited for them for 557 s);
it is not done, since the targets of the README's test command run in the order written.
