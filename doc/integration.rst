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

The two clocks are asynchronous to each other; every crossing is inside ``ers_regs`` through
the common synchronizer cells (``ers_sync2``, ``ers_cdc_handshake``, ``ers_rst_sync``). Each
reset input is synchronized in its own domain; assert both resets together, for at least three
cycles of the slower clock.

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
UNIT=<module>``) and its figures are in the README; the whole top has not been synthesized in
this configuration (known-issues list).

Bring-up
--------

1. Release both resets. The shipped profiles are computed after reset: wait until their
   ``PROF_STATE`` reads valid.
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
takes the smallest shipped configuration (boot), which synthesizes to about 255,000 cells, and
lays it out unit by unit:

1. The flow's synthesis of the whole top (the same run as ``make synth CONFIG=boot``), which
   keeps the unit-sized modules of the hierarchy.
2. For each unit of ``PNR_UNITS``, smallest first (``ers_syn``, ``ers_prof``, ``ers_regs``,
   ``ers_rc``, ``ers_kes_bank``, ``ers_enc``, ``ers_era``, ``ers_csee``, ``ers_cbuf``, ``ers_qm``,
   ``ers_dm``, ``ers_dbg``; the boot configuration has one solver, so the solver bank is laid
   out once):
   ``syn/pnr/unit.tcl`` takes the unit's module, with the configuration's parameters, out of
   that netlist, and the stock flow lays it out from the one ``syn/config.mk`` (``UNIT``
   selects the design) and the one ``syn/ers.sdc``, through floorplan, placement, clock tree,
   global and detailed routing and the final report. The flow runs one unit at a time on
   ``PNR_JOBS`` cores (default 2); a unit whose layout does not finish is reported and the
   next one starts.
3. ``syn/pnr/summary.py`` reads each unit's final reports (``6_ers_pnr.rpt``, written by the
   final-report hook ``syn/pnr/final_report.tcl``, and the router's ``5_route_drc.rpt``) and
   passes a unit only with every signal net routed, no detailed-router DRC violation, no
   negative setup or hold slack at the slow (WC) or the fast (BC) corner, and no port without
   an input or output delay. A missing report or section, or a unit not run, fails.
4. ``make gate``: the gate-level tests of the boot netlist (below).

The constraints are those of the top: core_clk at 500 MHz, reg_clk at 100 MHz. A unit has its
core clock on port ``clk``; only the register block has both clocks, so the other units skip
the reg_clk constraints (the SDC says why). Every port of a unit but its clocks has an input or
output delay of 30 % of its clock's period, the same budget as the top's ports: the AXI4-Lite,
interrupt and register-reset ports of the register block on reg_clk, all others on core_clk.
``make pnr`` fails unless every unit and the gate-level tests pass. A unit takes about an hour
per 30,000 cells; run the target in the background.

What has been run: the steps of ``make pnr`` one by one (not the target as a whole), on a boot
netlist synthesized before every unit was kept as a module of its own, in which ``ers_regs``,
``ers_dm``, ``ers_cbuf`` and ``ers_kes_bank`` were merged into the top. ``ers_syn`` (4,479
cells) passed: 4,699 signal nets all routed, no DRC violation, worst setup slack +516.8 ps at
WC and +985.5 ps at BC, worst hold slack +52.7 ps at WC and +0.4 ps at BC. The other units
have not been laid out.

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
or NOR(q, NOT q), which are the same for either value of q in hardware but X for an X q. Every
control register that reaches such a gate has a reset (the Chien search's root count, the
profile generator's root index and the profile constant engine's step counters were given one
for this reason), so the top-level tests pass from X on the present boot netlist (5,615 core
cycles).

Not covered: the bound SystemVerilog checkers (protocol checkers on the ports of ``ers_top``,
each unit's checker) cannot bind into a netlist, so the top-level test runs without them and
relies on the scoreboard, the AXI4 monitor and the end checks; timing is not simulated (the
cell models run with zero delay, their specify blocks ignored; timing is the layout's static
timing analysis); the RAM macros are simulated by behavioural views, not by models from the
platform; the test runs in the core and register clocks' nominal ratio only.

What has been run, on the boot netlist of the present design (the whole-top boot synthesis of
``make pnr``'s first step) on a shared machine: ``make gate`` (from X) passed in 1,083 s of wall
time: the reset test and both top-level tests from X (5,615 core cycles). On the netlist before
the profile engine's reset, ``make gate GATE_START=random`` passed in 763 s and the same tests
from X stopped at the first read of a profile's STATE, whose RDATA carried X. Earlier, on the boot netlist of an earlier design (248,504
cells): ``make gate`` passed in 548 s of wall time (9 min 8 s; one core): the reset test (14 control outputs known for 400 core cycles after reset), then
both top-level tests from a random start, 5,615 core cycles simulated in 470 s
(``DecSingleTest`` 2,950 cycles, 13 jobs and 13 codewords checked; ``EncSingleTest`` 2,665
cycles, 12 jobs and 12 codewords checked). Icarus runs this netlist at about 12 core cycles a
second; compiling it takes about 25 s, loading it about 20 s, the random start 15 s. From X
(``run_gate.py --start x``) ``DecSingleTest`` fails after 1,420 core cycles and
``EncSingleTest`` after 1,315, for the reasons above. Verilator was tried as the simulator of
the top-level tests: it had not finished reading this netlist after 30 minutes, and is not
used.

Continuous integration
----------------------

``.ci/run`` installs what the checks use and runs the README's test command (``make lint elab
formal test coverage mutants``); CI's limit is 120 minutes, and a CI machine may have two cores.

Two-core figure of the suite of the enterprise and boot configurations (before the wide
configuration's build and benches): a clean clone with an empty HOME, the whole run pinned to
two cores (``taskset -c 6,7``) while other work kept the machine's other six cores busy (load
average about 30), took 80 minutes of wall time (4,821 s; 8,136 s of user and 542 s of system
CPU time). In order:

============================== ======== ====================================================
Step                           Wall     What ran
============================== ======== ====================================================
packages, tool check           13 s     ``apt-get``, ``command -v`` of each tool
``make lint``                  81 s     Verilator and slang on enterprise and boot, Verible
``make elab``                  106 s    Yosys on both configurations
``make formal``                46 s     the SymbiYosys tasks and ``tb_fv`` in Verilator
venv                           30 s     ``pip install -r dv/requirements.txt``
``make test``                  2,698 s  333 test cases: 328 passed, 5 known failures
``make coverage``              7 s      lines 99.2 %, branches 99.1 %, 92 cover points
``make mutants``               1,841 s  27 killed, 1 proved equivalent (eqy), 2 waived
============================== ======== ====================================================

Inside ``make test`` (from the logs' times), two at a time: the Verilator builds took 2,786 s
of the 5,396 s that the two workers had (enterprise's top level 1,090 s, boot's 490 s, the
static bench and the 12 unit builds 1,200 s), the benches' runs 2,559 s (the longest
``top_enterprise_errors``, 242 s); both workers were busy to the last 30 s. Inside ``make
mutants``: a boot top-level mutant took 60 to 270 s (the short ones where ccache held the
model's objects from an earlier mutant: Verilator numbers its temporaries across the design,
so most one-line changes change every generated file), the enterprise one 467 s, the eqy proof
155 s, a unit one 7 to 42 s. So on two cores both steps are bound by CPU time, not by the
order of the work.

Eight-core figure of the present suite, the wide configuration included (404 test cases): a
clean clone with an empty HOME, not pinned, on a machine whose other work had mostly ended,
took 36 minutes of wall time (2,184 s): lint, elab and formal of the three configurations 10
minutes, ``make test`` 399 passed and 5 known failures, ``make coverage`` lines 99.2 % and
branches 98.1 %, ``make mutants`` 563 s (27 killed, 1 proved equivalent, 2 waived). The
present suite has not been timed on two cores; from the figures above (the wide build is
larger than enterprise's, its three benches about 8 minutes of simulation) it is expected
near 100 minutes there, within the limit but with less margin than before.

What ``dv/run.py`` and ``dv/mutants/run_mutants.py`` do to shorten the run, every test case
and check unchanged (same RTL, Verilator options, assertions, seeds, wall-clock limits and
coverage data of the same run):

* A build folder is built once, by its first bench, under that bench's wall-clock limit; then
  the benches on that build run side by side rather than one after another. Builds and runs
  start longest expected first, from a table of this run's figures (``EXPECTED_S``; the wide
  configuration's are estimates), so that the top-level builds start at once and the unit
  benches fill the end. A build that fails fails its bench, and the next bench of the build
  builds again (after a time-out, from an empty folder: a killed link leaves an empty
  executable that make takes for up to date); the output lines and the summary are as before
  for a bench that times out, a build error on a shared build, a crash, a missing test module
  and a known failure (checked on small benches of a common cell, before and after).
* The number of benches at once and the C++ compile's ``make -j`` (at most 4) come from the
  CPU affinity (``os.sched_getaffinity``; ``nproc`` in the Makefile); cocotb took the machine's
  cores, so a run pinned to two cores compiled four files at once.
* The model's per-cycle code is compiled at ``-O1`` (``OPT_FAST``) instead of Verilator's
  default ``-Os``; its construction and initial code stays at Verilator's default (``-O0``).
  Measured on the boot top-level build (same generated C++): 243 s of user CPU time at ``-Os``
  and 184 s at ``-O1`` one after the other on two cores, 247 s and 194 s side by side on one
  core each (about a fifth less); ``DecJobsTest`` simulated in 46 s of CPU time at ``-O1``
  against 49 s at ``-Os``.
* Every build compiles through ccache (cache in the build folder), so that the Verilator
  runtime (about 30 s of CPU time at ``-Os``: ``verilated.cpp``, ``verilated_vpi.cpp`` and the
  others) is compiled once for the whole run; a second unit build found 6 of its 40 compiles in
  the cache.
* The mutants' quick builds compile the model at ``-O0`` instead of ``-O1``: 108 s of user CPU
  time instead of 190 s for the boot top level; their one test case simulates more slowly
  (``DecJobsTest`` 82 s of CPU time instead of 51 s), which the build more than pays for. The
  enterprise mutant starts first.

Estimate of the saving on two cores, from the figures above (not measured as a whole run): in
``make test`` a fifth of the top-level builds' compile time (about 320 s of the two workers'
time), the runtime of 14 of the 15 builds (about 420 s) and a fifth of the unit models'
compile time (about 130 s), so about 7 minutes of wall time; in ``make mutants``
about 40 % of the compile time of each mutant that misses the cache, less the slower
simulation, about 4 to 5 minutes. So about 68 minutes for the suite above on two cores. The
wide configuration adds a top-level build larger than enterprise's and about 25 test cases;
not timed on two cores. On more cores the side-by-side benches matter most: before, the
enterprise build's seven benches ran one after another behind its build (about 2,200 s at the
two-core figures above); now the longest path is a build and its longest bench.
