# Etna-RS

Reed-Solomon encode and decode engine for SSD and storage controllers, as a SystemVerilog IP
repository: GF(2^8) and GF(2^10) codes chosen at run time through a profile table, up to 32
parity symbols, errors and erasures, shortened and punctured codes, eight job queues in memory,
an AXI4 manager and an AXI4-Lite register port, three-read combining, a debug and performance
monitor, 16 symbols per cycle.

```
 AXI4-Lite --[ers_regs + CDC]-- register buses ---------------------------------------+
                                                                                      |
 AXI4 R --> [dm read engine + ROB] --> [rc packer] --+--> [enc] ----------------------+ |
   ^  descriptors --> [qm]                          |                              | |
   |                                                +--> [syn] --> [era] --> [kes bank] --> [csee]
 AXI4 AR <-- read commands (qm)                     +--> [cbuf fill]   [cbuf corrector] <--+
                                                                         |        |
 AXI4 AW/W/B <-- [dm write engine] <-- [dm byte packer] <-- in-order merge of enc and cbuf
                   ^ status records, completion entries (qm)
 [dbg] monitor: taps every unit boundary, injection stage after the packer, release gate
       before the output merge, counters, trace, halt readout on the register bus
```

## Configurations

| parameter | enterprise | boot |
|---|---|---|
| symbols per cycle `P` | 16 | 4 |
| `T_MAX` (n-k up to 2*T_MAX) | 16 | 4 |
| queues / job slots | 8 / 4 | 2 / 4 |
| solvers / buffer slots | 2 / 4 | 1 / 2 |
| AXI data width, reads / writes outstanding | 128, 16 / 8 | 32, 4 / 4 |
| profiles | 8 | 2 |

File lists: `rtl/cfg/enterprise.f`, `rtl/cfg/boot.f`.

## What works now

Every unit, the debug and performance monitor included, is built and wired into `ers_top`. At
the top level, in both configurations, the tests run encode, decode and combine-and-decode jobs
over several queues with random memory latency and backpressure, unaligned addresses and 4 KB
boundaries: errors and erasure bitmaps up to and past n-k, punctured, shortened and first-root
profiles written through the registers in both fields, two- and three-copy combining with read
bursts returned out of order, back-to-back t = 16 codewords on the paired solvers, AXI SLVERR
and DECERR on every stream, queue aborts, profile rewrites in flight, CQ credit, ring wrap,
interrupt coalescing, the monitor's counters, trace, injection and halt. Every destination byte,
status record and completion entry is checked against the reference model (itself checked
against reedsolo and galois); AXI4, AXI4-Lite and valid/ready checkers are bound into every
interface. `doc/known-issues.rst` lists every failing test, missed target, unbuilt feature and
known weakness; the test plan (`doc/testplan.rst`) lists every test and cover point.

Measured by `make test` (bench `top_enterprise_perf`), enterprise:

| figure | measured | requirement |
|---|---|---|
| RS(255,239) decode input, 64 codewords, at most 8 errors each | 14.66 B/cycle, AXI read busy 91.6% | at least 14 B/cycle, 85% |
| RS(255,239) encode, 64 codewords | 15.92 B/cycle | at least 15 B/cycle |
| RS(255,239) last R to first W of a codeword, isolated / worst of 64 | 48 / 51 cycles | at most 48 (worst of 64 missed) |
| RS(528,514) decode input, 64 codewords, at most 7 errors each | 15.98 B/cycle, AXI read busy 99.9% | at least 12 B/cycle |
| three-read combine-and-decode of RS(255,239), output | 5.06 B/cycle | at least 4.5 B/cycle |
| RS(255,239) decode with every trace event and counter snapshots running | 14.69 B/cycle either way (1111 cycles) | unchanged |

Measured by `make synth CONFIG=<name>` (stock-flow synthesis on ASAP7, OpenSTA at the slow
corner for setup, both corners for hold, before placement). Boot is of the design as it lands;
enterprise (about two hours of synthesis) is of the design before the last round of changes
(the monitor's injection folded into the next registers, the read pacing moved to the read
scheduler, the byte-packer and combiner-ring retiming) and was not repeated:

| | enterprise | boot |
|---|---|---|
| core_clk 2.0 ns, worst setup slack | +390.6 ps (byte packer to write channel) | +464.3 ps (dispatch to profile lock) |
| reg_clk 10 ns, worst setup slack | +3783.3 ps | +3783.1 ps |
| hold, slow / fast corner | -2.1 / -51.9 ps (macro inputs, before hold repair) | +17.6 / -42.5 ps (same) |
| cells, area | 853,252, 122,690 um2 | 248,512, 36,000 um2 |
| RAM macros | fakeregfile_128x64 x15, fakeregfile_32x46 x10, fakeram7_256x32 x16 | fakeregfile_128x64 x8 |

Cells and area by unit (same runs; the codeword buffer's area is mostly its RAM macros):

| unit | enterprise cells, um2 | boot cells, um2 |
|---|---|---|
| encoder (ers_enc) | 172,298, 21,921 | 14,239, 1,851 |
| monitor (ers_dbg) | 107,340, 20,979 | 44,607, 6,450 |
| Chien search (ers_csee) | 153,838, 19,122 | 29,129, 3,391 |
| data mover (ers_dm) | 78,662, 12,637 | 58,564, 8,077 |
| solver bank (ers_kes_bank) | 100,495, 12,252 | 13,568, 1,678 |
| queue manager (ers_qm) | 58,152, 8,405 | 42,721, 6,147 |
| erasure unit (ers_era) | 59,680, 7,753 | 16,903, 2,164 |
| profile unit (ers_prof) | 38,401, 6,154 | 7,254, 1,055 |
| packer and combiner (ers_rc) | 33,923, 4,351 | 11,107, 1,556 |
| syndrome (ers_syn) | 30,758, 4,317 | 4,479, 610 |
| codeword buffer (ers_cbuf) | 4,358, 3,272 | 4,148, 2,741 |
| top-level glue | 14,891, 1,361 | 34, 5 |
| register block (ers_regs) | 449, 164 | 1,759, 274 |

`make pnr` (boot, unit by unit) has laid out the syndrome computer only (every net routed, no
DRC violation, setup +516.8 / +985.5 ps and hold +52.7 / +0.4 ps at the slow / fast corner);
`make gate` passes (the boot netlist leaves reset in Icarus with every control output known).
Both ran on the boot netlist of the same earlier design state; the other layout units have not
run (known-issues list).

Measured by `make formal`: SymbiYosys proves the FIFO, skid buffer, both arbiters and the
monitor's saturating counter bank; the same properties hold in Verilator. Measured by `make
coverage` after `make test`: RTL lines 99.1%, branches 99.1% (limit 90%), every cover point of
the test plan met but the one of the known failing test. Measured by `make mutants`: of the 30
planted bugs, 27 killed, one proved equivalent with eqy, two waived with a reason.

## Build and test

Tools: Verilator 5, slang, Yosys with read_slang, SymbiYosys, Verible, lcov, Python 3.11 (the
test target creates a virtual environment under `build/` with cocotb, pyuvm, cocotbext-axi,
reedsolo and galois); OpenROAD-flow-scripts in `$FLOW_HOME` for synthesis.

Test command (what CI runs):

```
make lint elab formal test coverage mutants
```

* `make lint`: Verilator -Wall and slang on both configurations, Verible format check.
* `make elab`: Yosys reads both configurations and fails on latches, loops, undriven or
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

Documentation (reStructuredText) is in `doc/`: architecture, memory formats, register map, unit
microarchitecture, integration guide, test plan, known issues. `sw/` holds the register header
and a small driver.
