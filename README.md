# Etna-RS

Reed-Solomon encode and decode engine for SSD and storage controllers, as a SystemVerilog IP
repository: GF(2^8) and GF(2^10) codes chosen at run time through a profile table, up to 32
parity symbols, errors and erasures, shortened and punctured codes, eight job queues in memory,
an AXI4 manager and an AXI4-Lite register port, 16 symbols per cycle.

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

Every unit except the debug and performance monitor is built and wired into `ers_top`. At the
top level, in both configurations, the tests run encode and hard-decision decode jobs of the
shipped GF(2^8) and GF(2^10) profiles from one queue and from several, with random memory
latency and backpressure, unaligned addresses, descriptor-check failures and reset under
traffic; every destination byte, status record and completion entry is checked against the
reference model (itself checked against reedsolo and galois). Erasure bitmaps, punctured codes,
three-read combining, AXI error responses and queue abort are written in the RTL but not yet
tested at the top level. `doc/known-issues.rst` lists every unbuilt feature, failing test and
missed target.

Measured by `make test` (bench `top_enterprise_perf`), enterprise, RS(255,239):

| figure | measured | requirement |
|---|---|---|
| decode input, 64 codewords, at most 8 errors each | 16.0 B/cycle, AXI read busy 100% | at least 14 B/cycle, 85% |
| encode, 64 codewords | 15.94 B/cycle | at least 15 B/cycle |
| last R to first W of a codeword, isolated / worst of 64 | 53 / 74 cycles | at most 48 (missed) |

Not measured yet: RS(528,514) decode rate, three-read combine rate, any clock frequency (no
synthesis or layout target exists yet).

## Build and test

Tools: Verilator 5, slang, Yosys with read_slang, Verible, Python 3.11 (the test target creates
a virtual environment under `build/` with cocotb, pyuvm, cocotbext-axi, reedsolo and galois).

Test command (what CI runs):

```
make lint test elab
```

* `make lint`: Verilator -Wall and slang on both configurations, Verible format check.
* `make test`: every unit and top-level testbench; ends with `N passed, N failed`. Tests in
  `dv/known_failures.txt` are reported as known failures and do not fail the run.
* `make elab`: Yosys reads both configurations and fails on latches, loops, undriven or
  multiply driven nets.

Documentation (reStructuredText) is in `doc/`: architecture, memory formats, register map, unit
microarchitecture, integration guide, test plan, known issues. `sw/` holds the register header
and a small driver.
