# Etna-RS

Reed-Solomon encode and decode engine for SSD and storage controllers, as a SystemVerilog IP
repository: GF(2^8) and GF(2^10) codes chosen at run time through a profile table, up to 32
parity symbols, errors and erasures, shortened and punctured codes, eight job queues in memory,
an AXI4 manager and an AXI4-Lite register port, three-read combining, a debug and performance
monitor, 16 symbols per cycle (32 in the wide configuration of the next release).

```
 AXI4-Lite --[ers_regs + CDC]-- register buses -----------------------------------------------+
                                                                                              |
 AXI4 R --> [dm read engine + ROB] --> [rc packer] --+--> [enc] ------------------------------+ |
   ^  descriptors --> [qm]                          |                                      | |
   |                                                +--> [syn] --> [era] --> [rbd] --> [kes bank] --> [csee]
 AXI4 AR <-- read commands (qm)                     +--> [cbuf fill]            |                      |
                                                             [cbuf corrector] <-+-- errata, decisions --+
                                                                 |
 AXI4 AW/W/B <-- [dm write engine] <-- [dm byte packer] <-- in-order merge of enc and cbuf
                   ^ status records, completion entries (qm)
 [dbg] monitor: taps every unit boundary, injection stage after the packer, release gate
       before the output merge, counters, trace, halt readout on the register bus
 [rbd] rebuild unit (next release): erasure-only reconstruction of rebuild jobs
```

## Configurations

| parameter | enterprise | boot | wide (next release) |
|---|---|---|---|
| symbols per cycle `P` | 16 | 4 | 32 |
| `T_MAX` (n-k up to 2*T_MAX) | 16 | 4 | 16 |
| queues / job slots | 8 / 4 | 2 / 4 | 8 / 4 |
| solvers / buffer slots | 2 / 4 | 1 / 2 | 4 / 8 |
| AXI data width, reads / writes outstanding | 128, 16 / 8 | 32, 4 / 4 | 256, 16 / 8 |
| profiles / trace entries | 8 / 1024 | 2 / 16 | 8 / 1024 |

File lists: `rtl/cfg/enterprise.f`, `rtl/cfg/boot.f` (release 1.0) and `rtl/cfg/wide.f` (next
release, listed apart below under "Next-release features landed").

## What works now (release 1.0 scope)

Every unit, the debug and performance monitor included, is built and wired into `ers_top`. At
the top level, in both configurations, the tests run encode, decode and combine-and-decode jobs
over several queues with random and fixed memory latency (up to 320 cycles) and backpressure,
unaligned addresses and 4 KB boundaries: errors and erasure bitmaps up to and past n-k,
punctured, shortened and first-root profiles written through the registers in both fields, two-
and three-copy combining with read bursts returned out of order under the majority and the
strict vote (descriptor flag), back-to-back t = 16 codewords on the paired solvers, AXI SLVERR
and DECERR on every stream, queue aborts (a failed job's codewords discarded from their decision
on, counted and traced as discarded), profile rewrites in flight, CQ credit, ring wrap,
interrupt coalescing, the monitor's counters, trace, injection and halt. Every destination byte,
status record and completion entry is checked against the reference model (itself checked
against reedsolo and galois); AXI4, AXI4-Lite and valid/ready checkers are bound into every
interface. The known-issues list gives every failing test, missed target, unbuilt feature and
known weakness; the test plan lists every test and cover point.

Measured by `make test` (bench `top_enterprise_perf`), enterprise, with the test memory
answering every read burst a fixed number of cycles after its AR (the read latency column):

| figure | read latency | measured | requirement |
|---|---|---|---|
| RS(255,239) decode input, 64 codewords, at most 8 errors each | 2 | 14.85 B/cycle, AXI read busy 92.8% | at least 14 B/cycle, 85% |
| | 64 | 15.38 B/cycle, 96.1% | |
| | 128 | 15.54 B/cycle, 97.1% | |
| | 2, then 128 (second job, no reset) | 15.53 B/cycle, 97.1% | |
| RS(255,239) last R to first W of a codeword, isolated / worst of 64 (median) | 2 | 41 / 42 cycles (40) | at most 48 |
| | 64 | 42 / 43 cycles (40) | |
| | 128 | 42 / 45 cycles (41) | |
| | 2, then 128 (second job, worst of 64) | 46 cycles | |
| RS(255,239) encode, 64 codewords | 2 / 128 | 15.95 / 15.95 B/cycle | at least 15 B/cycle |
| | 2, then 128 (second job, no reset) | 15.95 B/cycle | |
| RS(528,514) decode input, 64 codewords, at most 7 errors each | 2 / 128 | 16.0 / 16.0 B/cycle, AXI read busy 100% | at least 12 B/cycle |
| three-read combine-and-decode of RS(255,239), output | AxiRam's own | 5.18 B/cycle | at least 4.5 B/cycle |
| RS(255,239) decode with every trace event and counter snapshots running | AxiRam's own | 14.86 B/cycle either way | unchanged |
| 256 one-codeword RS(255,239) decode jobs on eight queues (first data R to last completion entry) | 2 | 10.35 input B/cycle, 40.6 completions per 1,000 cycles | none (measured) |

These figures are of the present design, whose decode path holds the monitor's error-injection
stage as a register stage of its own and the rebuild unit and the errata merge of the next
release (a register stage each). Every performance test fails on
a missed target. The Chien search decides a codeword from a
scan of the error locator alone at 2P positions a cycle (8 pair rows for RS(255,239)), apart
from the value scan that fills the errata store. The read pacing counts the bytes between the
read scheduler and the write port per job slot, exactly, against a limit of three and a half
codewords plus a read-ahead allowance: the bytes the R port takes over the memory's read
latency, measured on copy-0 bursts (a slower or faster memory from the first burst that
shows it), or fixed by register (`PACE_CTRL`,
`PACE_STATUS`; specification, "Read pacing"). The job rate of short jobs is bounded by the four
job slots (queue manager chapter).

Measured by `make synth CONFIG=<name>` (stock-flow synthesis on ASAP7, OpenSTA at the slow
corner for setup, both corners for hold, before placement). Enterprise: the present design
(`make synth CONFIG=enterprise`, 81 minutes of synthesis and timing). Boot: the present design
(`make synth CONFIG=boot`, 13 minutes of synthesis and timing, the flow's synthesis step of
`make pnr`; the constraints of `syn/ers.sdc` with a flop's launch as every port's minimum
delay):

| | enterprise | boot |
|---|---|---|
| core_clk 2.0 ns, worst setup slack | +271.4 ps (codeword buffer's output through the monitor's release gate into the write engine's data burst queue) | +446.0 ps (the monitor's release gate to the write engine's data burst queue) |
| reg_clk 10 ns, worst setup slack | +6620.3 ps | +6610.2 ps |
| hold, slow / fast corner | -38.6 / -53.7 ps (data mover's reorder buffer macro data input, before hold repair) | -21.1 ps (the core reset synchronizer's first flop from its port) / -42.5 ps (codeword buffer macro address input), before hold repair |
| cells, area | 1,079,171, 154,405 um2 | 330,704, 47,164 um2 |
| RAM macros | fakeregfile_128x64 x19, fakeregfile_32x46 x11, fakeram7_256x32 x20 | fakeregfile_128x64 x8 |

Cells and area by unit (the codeword buffer's area is mostly its RAM macros):

| unit | enterprise cells, um2 | boot cells, um2 |
|---|---|---|
| encoder (ers_enc) | 174,626, 22,012 | 14,760, 1,885 |
| Chien search (ers_csee) | 188,275, 23,596 | 51,565, 6,439 |
| monitor (ers_dbg) | 111,019, 22,656 | 46,548, 7,052 |
| data mover (ers_dm) | 84,171, 13,298 | 61,725, 8,543 |
| solver bank (ers_kes_bank) | 77,428, 9,657 | 10,941, 1,396 |
| erasure unit (ers_era) | 66,741, 8,275 | 16,918, 2,166 |
| queue manager (ers_qm) | 50,193, 7,341 | 42,360, 5,964 |
| rebuild unit (ers_rbd) | 193,865, 25,372 | 43,657, 5,637 |
| profile unit (ers_prof) | 37,859, 6,024 | 7,437, 1,080 |
| syndrome (ers_syn) | 31,047, 4,363 | 4,574, 625 |
| packer and combiner (ers_rc) | 40,888, 5,373 | 13,277, 1,849 |
| codeword buffer (ers_cbuf) | 16,934, 5,513 | 12,551, 3,873 |
| errata merge (ers_cbuf_arb) | 3,303, 513 | 1,689, 261 |
| register block (ers_regs) | 2,776, 407 | 2,656, 388 |
| top-level glue | 46, 7 | 46, 7 (forks and reset synchronizers) |

Both grew with RAM parity (parity bits in every RAM word, checks and reports) and the rebuild
path (the rebuild unit, the errata merge, slot-addressed errata in the codeword buffer) from the
release 1.0 design's 854,023 cells and 122,587 um2 (enterprise) and 255,391 cells and 37,043 um2
(boot).

`make pnr` lays out the boot configuration in fifteen pieces from one whole-top synthesis: the
thirteen units, the errata merge (`ers_cbuf_arb`) and the top's own logic (`ers_top`: the reset
synchronizers, the forks and the parity gates, with every unit cut out and the wires between
units left to the assembly), each from `syn/config.mk` and `syn/ers.sdc`, with per-pin budgets
taken from the whole top's timing (`syn/pnr/budget.tcl`) that add up to the period along every
path between units, a flop's launch as the minimum delays, and each piece's unit pins timed
from one of its own flops (integration guide, "Layout"). The boot netlist of the present design
(sha256 de0245b6...03f5; two runs of the synthesis, from RTL that differed in comments only,
gave it byte for byte) passes the budget step (smallest capture margin 63.2 ps), and the table
gives each piece laid out from it (`make pnr`'s steps, piece by piece, read by
`syn/pnr/summary.py`; slack in ps; a pass has its flow ended with status 0, every net routed,
no detailed-router DRC violation, no negative slack, no slew, capacitance or fanout violation
and an empty constraint check; the clock latency is the latest arrival at the piece's flops):

| piece | cells (synthesis) | nets routed | WC setup / hold | BC setup / hold | clock latency, ps | result |
|---|---|---|---|---|---|---|
| ers_cbuf_arb | 1,689 | 2,834 | 73.3 / 38.1 | 149.8 / 8.9 | core 150.1 | pass (DRC 0, unrouted 0) |
| ers_regs | 2,656 | 3,703 | 66.7 / 37.3 | 149.4 / 3.7 | core 136.6 reg 144.6 | pass (DRC 0, unrouted 0) |
| ers_top | 46 | 159 | 21.9 / 30.6 | 64.2 / 9.3 | core 59.0 reg 53.3 | pass (DRC 0, unrouted 0) |
| ers_syn | 4,574 | 5,016 | 75.7 / 36.0 | 154.6 / 4.0 | core 150.9 | pass (DRC 0, unrouted 0) |
| ers_prof | 7,437 | 8,358 | 64.7 / 46.9 | 151.1 / 4.3 | core 148.7 | pass (DRC 0, unrouted 0) |
| ers_kes_bank | 10,941 | 11,301 | 63.2 / 56.4 | 148.0 / 4.6 | core 142.8 | pass (DRC 0, unrouted 0) |
| ers_cbuf | 12,551 | 14,624 | 19.3 / 58.7 | 132.4 / 11.3 | core 258.8 | pass (DRC 0, unrouted 0) |
| ers_rc | 13,277 | 15,979 | 46.0 / 34.3 | 126.4 / 1.9 | core 220.0 | pass (DRC 0, unrouted 0) |
| ers_enc | 14,760 | 14,692 | 6.5 / 33.1 | 108.1 / 4.1 | core 166.7 | pass (DRC 0, unrouted 0) |
| ers_era | 16,918 | 16,864 | 51.3 / 28.5 | 145.0 / 2.8 | core 190.6 | pass (DRC 0, unrouted 0) |
| ers_rbd | 43,657 | 43,866 | 49.3 / 27.2 | 147.1 / 1.5 | core 273.1 | pass (DRC 0, unrouted 0) |
| ers_qm | 42,360 | 46,834 | 10.4 / 45.7 | 139.4 / 1.7 | core 287.5 | pass (DRC 0, unrouted 0) |
| ers_dbg | 46,548 | 52,837 | 4.6 / 23.3 | 34.4 / 0.4 | core 301.6 | pass (DRC 0, unrouted 0) |
| ers_csee | 51,565 | 51,712 | 19.2 / 39.7 | 148.1 / 0.8 | core 266.6 | pass (DRC 0, unrouted 0) |
| ers_dm | 61,725 | 67,734 | 21.4 / 33.1 | 124.8 / 3.0 | core 343.4 | pass (DRC 0, unrouted 0) |

All fifteen pieces pass (`syn/pnr/summary.py` over the fifteen: every piece of one netlist); the
monitor's smallest setup slack (4.6 ps at the slow corner) and the encoder's (6.5 ps) are on the
release gate's outputs and the encoder's input ready (known-issues list, unit boundaries). The
pieces past 40,000 cells took 44 minutes (the rebuild unit) to 77 minutes (the monitor) each on
eight cores, one at a time with at most one small piece beside them (their detailed route holds 15
to 20 GB); the fifteen took 5 hours of wall time in those two lanes. The errata merge's piece
passes with a second hold repair after its clock tree (integration guide, "Layout"). The assembly
check of `make pnr` (`syn/pnr/assembly.tcl`: the whole top with every piece's routed netlist and
parasitics, both corners) passes: worst slack 72.5 ps setup at the slow corner, 0.6 ps hold at the
fast, 307.6 ps setup and 13.1 ps hold between pieces (integration guide, "Layout"). With `make
gate` below and `make synth CONFIG=enterprise` above, the release sign-off of the requirements has
passed on this netlist. `make pnr`'s steps were run with the target's own commands (its synthesis,
the budget step, each piece's cut and flow, the summary over the fifteen, the assembly check), the
pieces in the two lanes above instead of one after another as a single run of the target lays them
out.

`make gate` on this netlist passes (633 s): the reset test (from X in Icarus the netlist
leaves reset with every control output known, 14 outputs, 400 cycles) and the top-level tests
`DecSingleTest` and `EncSingleTest` started from X, every byte, record and completion checked
(5,615 core cycles).

Measured by `make formal`: SymbiYosys proves the FIFO, skid buffer, both arbiters, the credit
counter (the write engine's outstanding writes) and the monitor's saturating counter bank; the
same properties hold in Verilator. Measured by `make coverage` after `make test` (441 test
cases, the wide benches included: 438 passed, three known failures, listed in the known-issues
list): RTL lines 99.1% (4,976 of 5,022), branches 99.1% (41,800 of 42,199; limit 90%), 92 cover
points of the test plan, two of them short of a case through the known failing tests. Measured
by `make mutants`: of the 30 planted bugs, 27 killed, one proved equivalent with eqy, two waived
with a reason. `.ci/run` on a clean clone with an empty HOME passed in 18 minutes 10 s on an
eight-core machine (the present suite of 441 cases), and in 39 minutes 4 s pinned to two of
its cores (`taskset -c 0,1`, the machine otherwise idle; integration guide, "Continuous
integration").

## Next-release features landed

These come after the release 1.0 scope above. The synthesis, layout and gate-level figures
above are of the present design, with them; the per-unit figures below say their design.

**Parity on every internal RAM** (specification, "RAM parity"). Every `ers_ram_1r1w` and
`ers_ram_1p` stores one even-parity bit per byte beside its word and checks it on read
(`PARITY`, on in every configuration). A failing word that its unit uses is reported with its
RAM and word address: the job whose data or descriptor it was completes with status `PARITY`
(8, the RAM in bits 115:112), in order, with its remaining codewords discarded as after a read
error; a failing write beat leaves with WSTRB = 0; a failing completion entry puts its queue
in the CQ error state; a failing trace entry reads back with its PERR flag. `ERR_CAUSE.PARITY`
raises the error interrupt, `PAR_CAPTURE` holds the first error's RAM and address, the monitor
counts each RAM's errors (`PAR_ERR[r]`), and `PAR_INJ` inverts the stored parity of a RAM's
next writes (one shot or a count) without stalling anything. Measured by `make test`: the 16
parity tests (`dv/tests/test_par_*.py`: an injected error in each of the nine RAMs while other
queues run, two RAMs of one job, the last codeword, an abort race, a completion entry with
failing beats) pass in both
configurations with every other job's bytes, records and completions checked against the
model; the register test `RegsParityTest`, the wrapper bench `unit_cells_ram`, and a bound
checker that fails any test in which a parity report rises without an injection armed. Every
figure of the performance table was unchanged with parity in (bench `top_enterprise_perf`,
before the rebuild path: decode 15.44 / 15.50 / 14.64 B/cycle at read latency 2 / 64 / 128,
worst latency 39 / 40 / 43 cycles, encode 15.95 / 15.48, RS(528,514) 16.0, combine 5.18, job
rate 10.67 B/cycle). Cost by `make synth CONFIG=<name> UNIT=<unit>` (before placement, without
and with parity; measured on the monitor before its injection stage had its register stage):

| unit | configuration | cells | area, um2 | worst setup slack, ps |
|---|---|---|---|---|
| codeword buffer (ers_cbuf) | enterprise | 9,742 to 11,301 | 3,771 to 3,966 | +425.9 to +375.1 |
| data mover (ers_dm) | enterprise | 81,583 to 86,433 | 12,966 to 13,565 | +191.3 to +139.5 |
| queue manager (ers_qm) | enterprise | 52,239 to 53,087 | 7,425 to 7,634 | +233.4 to +252.5 |
| monitor (ers_dbg) | enterprise | 100,073 to 101,675 | 20,067 to 21,623 | +185.1 to +129.2 |
| monitor (ers_dbg) | boot | 40,580 to 42,515 | 6,156 to 6,449 | +314.4 with parity |

The worst paths are those of the design without parity (the monitor's: its injection stage's
output to the decode fork, 56 ps less slack in this run with no parity logic on it); no parity
path is among the 20 worst of any of these units. RAM macros with parity (enterprise): the
descriptor prefetch takes seven register-file macros instead of six and the trace twenty
single-port macros instead of sixteen; the others keep their count.

**Erasure-only rebuild path** (specification, "Rebuild path"). Opcode 4 (rebuild) rebuilds up to
n-k symbols lost at the same positions of every codeword of a job: a list of 16-bit positions at
the bitmap address, its length in descriptor bits 53:48, the punctured positions added by the
engine. The rebuild unit (`rtl/rbd`), beside the erasure unit in front of the solver bank,
computes the job's reconstruction constants once (per position X^-1, the coefficients of
Gamma(x)/(1+X x) and X^-(fcr+e-1) / D, D being the product that is zero exactly for a repeated
position) and, per codeword, the erased values and the spare errata syndromes from the syndrome
computer's plain syndromes, as dot products in 2*T_MAX lanes (four terms a step, five variable
multipliers a lane), so no erasure-unit pass lies on the rebuilt path; the codeword still passes
the erasure unit, whose output carries it to the solver bank in order (as a skip token when
rebuilt). A codeword whose spare errata syndromes are not zero falls back to the solver bank and
the Chien search with the same erasures. The status record says which path decided (flags
rebuilt, fallback, and unchecked for e = n-k); the counters `CW_REBUILT`, `CW_FALLBACK`,
`CW_UNCHECKED` and the `CW_DECISION` trace event carry the same. A bad list ends its job with
status `BAD_LIST` (9): at dispatch for too many entries or an odd address, after the list read
(like an AXI error, in order, nothing written) for an entry out of range or a repeated position.
The codeword buffer takes errata rows and decisions from both sources by buffer slot
(`ers_cbuf_arb` merges them; a row not sent reads as zero), with one errata area per slot: the
enterprise errata store doubles to 256 x 160 (six register-file macros instead of three).
Measured by `make test`: the nine rebuild tests (`dv/tests/test_rbd_*.py`: every e from 1 to n-k
in message, parity and punctured positions, fallback with one and several errors, e = n-k,
e = 0, each kind of bad list, rebuild jobs mixed with decode, encode and combine jobs on other
queues, abort, SLVERR and DECERR on the list and on the codewords, counters and trace) pass in
both configurations against the model (reedsolo and galois), as do the descriptor-check test,
the 11 tests of the unit bench `unit_rbd_boot` / `unit_rbd_enterprise` / `unit_rbd_wide` and the
skip-token tests of the solver bank and the Chien search. Targets (`top_enterprise_perf`, read
latency 2):

| figure | measured | requirement |
|---|---|---|
| RS(255,239), 16 erased positions, 64 codewords: input rate | 15.53 B/cycle | at least 14 B/cycle |
| the same: last R to first W, isolated / worst of 64 | 29 / 30 cycles | at most 32 |
| RS(255,223), 32 erased positions: input rate | 15.48 B/cycle | at least 14 B/cycle |
| RS(528,514) in GF(2^10), 14 erased positions: input rate | 16.0 B/cycle | at least 12 B/cycle |

The latency (36 / 38 cycles when the values came from the erasure unit's errata syndromes) is
met with the values from the plain syndromes and a rebuild job's read pacing limit of three
codewords (specification, "Read pacing"); the RS(255,223) rate (13.78 B/cycle once) since the
limit grows with a decode job's solver iterations past n-k = 16. In the wide configuration
RS(255,223) with 32 erased positions is rebuilt at 18.05 B/cycle against 28, set by the
erasure unit's interval (`top_wide_perf`, a known failure). The rebuild unit on plain
syndromes has not been synthesized alone; its cells in the whole-top boot synthesis of the
present design are 43,657 (table above).

**32-symbol-per-cycle configuration, wide** (architecture, "Configurations"; integration
guide, "Wide configuration"). `rtl/cfg/wide.f`: P = 32, T_MAX = 16, four solvers, eight buffer
slots, 256-bit AXI, on the same RTL: every unit scales by its parameters and generate
branches (a one-beat descriptor and a half-beat completion entry in the queue manager; the
encoder's output in decode framing at P >= 2*T_MAX, so that the parity fills the last message
beat; a registered errata RAM write in the codeword buffer above four slots; deeper summary
queues in the erasure unit at P = 32; the read pacing's K of 6.75 codewords at 256 bits and,
in every configuration, a limit that grows with a job's n-k past 16).
`make lint` and `make elab` cover it. Measured by `make test`: the wide top-level benches
(`top_wide_main`, `top_wide_errors`: decode, encode and combine over every queue, erasures up
to and past n-k, punctured and shortened profiles, GF(2^10), the solver bank at four with
back-to-back t = 16 codewords and the write channel stalled, 4 KB burst cutting at 256 bits,
SLVERR, DECERR, an abort) pass against the model, as do the unit benches `unit_syn_wide`,
`unit_era_wide`, `unit_kes_wide`, `unit_csee_wide` and `unit_rbd_wide` (but its known
`RbdPerfTest`). Targets (`top_wide_perf`):

| figure | read latency | measured | requirement |
|---|---|---|---|
| RS(255,239) decode input, 64 codewords, at most 8 errors each | 2 | 31.39 B/cycle, AXI read busy 98.1% | at least 28 B/cycle, 85% |
| | 64 | 31.57 B/cycle, 98.7% | |
| | 128 | 31.69 B/cycle, 99.0% | |
| RS(255,239) last R to first W, isolated / worst of 64 | 2 / 64 / 128 | 38 / 44, 38 / 46, 38 / 48 cycles | at most 48 |
| RS(255,223) decode input, 64 codewords, 16 errors each | 2 | 31.39 B/cycle | at least 28 B/cycle |
| RS(255,239) encode | 2 / 128 | 31.94 / 31.94 B/cycle | at least 30 B/cycle |
| RS(528,514) decode input | 2 / 128 | 32.0 / 32.0 B/cycle | at least 24 B/cycle |
| three-read combine-and-decode of RS(255,239), output | AxiRam's own | 10.13 B/cycle | at least 9 B/cycle |

Synthesis: the whole top has not been synthesized in the wide configuration (known-issues
list). Unit synthesis at the wide parameters (`make synth CONFIG=wide UNIT=<module>`, before
placement, slow corner, 2.0 ns) gives figures of the wide unit only where the unit's interface
ports do not depend on P or the bus width, since the run elaborates those ports at their
defaults: the solver bank (`UNIT=ers_kes_bank`, four solvers) 156,360 cells, 19,317 um2, worst
setup slack +299.2 ps; the data mover through its plain-port form (`UNIT=ers_dm_flat`, measured
with K = 7) 129,155 cells, 20,346 um2, +26.5 ps. The other units' runs at P = 32 (unit
chapters) lose the lanes past 16 that reach only such ports and are not wide figures.

## Build and test

Tools: Verilator 5, slang, Yosys with read_slang, SymbiYosys, eqy, Verible, lcov, Python 3.11
(the test target creates a virtual environment under `build/` with cocotb, pyuvm, cocotbext-axi,
reedsolo and galois); OpenROAD-flow-scripts in `$FLOW_HOME` for synthesis and layout, with
KLayout for the flow's GDS merge; OpenSTA (`sta`) for `make sta` (run by `make synth`) and the
pin budgets of `make pnr`; Icarus Verilog (`iverilog`, `vvp`) for `make gate`.

Test command (what CI runs):

```
make lint elab formal test coverage mutants
```

* `make lint`: Verilator -Wall and slang on the three configurations, Verible format check.
* `make elab`: Yosys reads the three configurations and fails on latches, loops, undriven or
  multiply driven nets.
* `make formal`: SymbiYosys proofs of the common control cells (`dv/formal`), then the same
  properties in Verilator.
* `make test`: every unit and top-level testbench, benches in parallel on the machine's cores;
  ends with `N passed, N failed`. Tests in `dv/known_failures.txt` are reported as known
  failures and do not fail the run.
* `make coverage`: RTL line and branch coverage of the last `make test` run and the test
  plan's cover points; ends with its own `N passed, N failed` line.
* `make mutants`: the planted bugs of `dv/mutants/mutants.tsv` (deliberate test bugs, each in
  its own copy), each against the test that must catch it, in a quick build of the smallest
  bench where the line has an effect (no line coverage, C++ at -O1, through ccache where
  installed); equivalence proofs with eqy; ends with its own summary line.
* `make synth CONFIG=enterprise|boot`: stock-flow synthesis and timing on ASAP7 (not in CI).
* `make pnr`: layout of the boot configuration in pieces by the stock flow, their summary, the
  assembly check, then `make gate` (not in CI; a piece took 6 minutes to 3 hours on eight cores).
* `make gate`: the boot netlist's reset test from X and the top-level tests `GATE_TESTS` on it
  in Icarus, from X (`GATE_START=random` starts them from a random power-up state instead; not
  in CI; about 10 to 20 minutes).

Documentation (reStructuredText) is in `doc/`: architecture, memory formats, register map, unit
microarchitecture, integration guide, test plan, known issues. `sw/` holds the register header
and a small driver.
