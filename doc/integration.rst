Integration guide
=================

Deliverables
------------

* ``rtl/`` the design: ``rtl/ers.f`` lists every source in compile order; ``rtl/cfg/enterprise.f``
  and ``rtl/cfg/boot.f`` add the parameters of the two shipped configurations.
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
formal test coverage mutants``). Measured on a clean clone with an empty HOME, the whole run
pinned to two cores (``taskset -c 0,1``) while other work ran on the machine's other cores:
61 minutes of wall time (3,679 s: lint, elab and formal 3 minutes, ``make test`` 237 passed and 1
known failure in 31 minutes, coverage 1 minute, mutants 27 minutes), within CI's limit of 120 minutes,
on the design before RAM parity; the 46 test cases that parity added and the 49 of the rebuild
path (two more top-level benches on the existing builds, the rebuild unit's bench in two
configurations, and short tests) have not been timed on two cores. On eight cores shared with
two layouts the present run took 56 minutes (``make test`` 328 passed and 5 known failures).
``make test`` uses every core it is
given (at most eight), ``make mutants`` as many; on more cores the run is correspondingly
shorter.
