Register block (ers_regs)
=========================

Function
--------

AXI4-Lite subordinate (32-bit data, 16-bit byte address) on ``reg_clk``; one clock-domain
crossing of every access to ``core_clk``; the global registers; the address decoder that
forwards the queue, profile and monitor ranges to their owners on ``ers_regbus_if``; the
interrupt status and the interrupt levels synchronized back to ``reg_clk``; for RAM parity
(a next-release feature, architecture chapter, "RAM parity"), the cause ``ERR_CAUSE.PARITY``
and the first-error capture ``PAR_CAPTURE``.

Structure
---------

``ers_regs_axil`` (reg_clk)
  AW, W and AR each have a one-entry holding register, and each READY is a register that is
  high while its entry is empty (from reset on): a handshake that does not start an access at
  once fills the entry and lowers READY, which rises again when the access is taken. AW and W
  may so arrive in either order or together. One access crosses at a time: a write starts once
  its AW and W are held or arrive in that cycle, a read once its AR is; when both wait they take
  turns. An access that finds the block idle starts in the cycle of its last handshake; one
  that arrives while another is crossing waits in its entries and starts in the cycle after
  that one's response handshake, so the port's rate is the crossing's. The request
  ``{we, addr, wdata, wstrb}`` is registered and crosses through ``ers_cdc_handshake``: the
  data register is held stable while a request toggle crosses a two-flop synchronizer; the
  response ``{rdata, err}`` returns through a second handshake. ``err`` gives SLVERR. BVALID
  and RVALID are registers set with the response state, and RDATA, BRESP and RRESP are the
  response registers, so every AXI4-Lite output of the block comes from a register and no
  path runs from an input port to an output port. A core-domain reset during an access
  answers it SLVERR; either reset restarts both halves of both crossings (hazards below).

``ers_regs_file`` (core_clk)
  Decodes the address: ``0x0000-0x0FFF`` global (answered the next cycle), ``0x1000`` queue
  manager, ``0x2000`` profile unit, ``0x3000`` and ``0x8000-0xFFFF`` monitor; others SLVERR.
  A unit access holds ``req`` until the owner's one-cycle ``ack``. Status registers are set by
  event pulses and cleared by writing 1; a set in the same cycle as the clear wins, so no event
  is lost. Interrupt levels (status AND enable) are registered before the synchronizers.
  The global range decodes offsets ``0x000-0x07F`` (the last register is ``PAR_CAPTURE`` at
  ``0x040``); other offsets answer SLVERR.

RAM parity
----------

Cause. ``ers_top`` drives ``err_event[ERR_PARITY]`` with the OR of every ``valid`` of the
collected reports (``perr``, nine entries in ``par_ram_e`` order), so a report sets
``ERR_CAUSE.PARITY`` (bit 4) and ``IRQ_STATUS.ERROR`` one cycle later, as any other cause; the
error interrupt follows when enabled. Clearing is W1C like the other causes.

Capture. ``PAR_CAPTURE`` (``0x0040``, RO) is a register of the core domain, read through the
same crossing as every register: ``VALID`` (31), ``RAM`` (19:16) and ``ADDR`` (15:0). The
register file takes ``perr`` (``ers_perr_if``, ``mon`` modport) directly. While ``VALID`` is 0,
the first cycle with any report loads the lowest-numbered reporting RAM and its word address and
sets ``VALID``; later reports leave it unchanged (they are counted by the monitor's
``PAR_ERR`` counters). A write that clears ``ERR_CAUSE.PARITY`` (W1C, bit 4 with byte 0
strobed) clears ``VALID``. A report in the cycle of that clear is not lost: it is captured as
the first error of the new period (``VALID`` stays 1 with its RAM and address), just as its
cause bit stays set (a set wins over the clear). So ``VALID`` equals ``ERR_CAUSE.PARITY`` in
every cycle, and software that reads ``PAR_CAPTURE`` then clears the cause loses only the
reports that come between its read and its clear (still counted). While ``VALID`` is 0 the
register reads 0; the RAM and address fields are registers with an enable and are masked by
``VALID``. Reset 0. The report's ``job`` and ``slot`` are the queue manager's and not used
here. Cost: 21 flip-flops, a nine-way priority select of 20 bits and one read-multiplexer
entry. The reports come from registers in their units; the select is the only logic between
them and the capture register.

Parameters
----------

The block's logic depends on the configuration only through ``N_QUEUES`` (queue interrupt status,
enable and levels) and the constants of ``CONFIG0`` and ``CONFIG1``; the address map and every
other register are fixed. All fields fit the wide configuration: ``CONFIG0`` reads
``0x8848_1020`` (P = 32, T_MAX = 16, 8 queues, 4 solvers, 8 slots, 8 profiles) and ``CONFIG1``
``0x0A08_1020`` (32 bus bytes, 16 reads and 8 writes outstanding, 2^10 trace entries). The one
register sized by P, the monitor's ``INJ_LANES`` (bits P-1:0), is held in the monitor's register
file (``ers_dbg_regs``): at P = 32 it is the whole 32-bit word, written from bits 31:0 and read
back zero-extended to 32 bits, which holds for P up to 32 (the monitor's window layout rejects a
larger P at elaboration).

Latency
-------

An access takes about three core cycles to cross in, the owner's answer time (one cycle for
global registers), and about three reg cycles back, plus the AXI4-Lite handshakes: the access
starts in the cycle of its last request handshake, and BVALID or RVALID rises in the cycle
after its answer arrives. Interrupt
levels follow the core-domain status by one core cycle and two reg cycles.

Hazards
-------

* Only one access is in flight, and the answer of an access cut by ``reg_rst`` never enters
  the response crossing, so the response crossing is free whenever an answer is passed (the
  checker asserts it); the request payload stays stable for the whole crossing.
* Resets of the crossings. Each reset enters the other domain through a reset synchronizer
  (``ers_rst_sync``): ``core_rst`` into ``reg_clk``, ``reg_rst`` into ``core_clk``. A reset
  is seen there one cycle of that clock after it rises, before any crossing toggle that it
  clears can arrive (a toggle takes two synchronizer flops and a register), and released two
  cycles after it falls. Each half of both crossings is reset by its own domain's reset or the
  other reset seen in its domain, so on either reset both halves restart with their toggles
  cleared and no half sees a toggle that no transfer made; the half of the domain that was
  reset alone leaves reset first, and a request it sends meanwhile waits in its crossing until
  the other half is released. Either reset, alone or with the other, must be held for at least
  three cycles of the slower clock (the reset synchronizers' input rule, and the time the other
  domain takes to clear its toggles); a shorter pulse may be missed by the other domain.
* Core-domain reset. An access that is being sent or waits for its answer when ``core_rst``
  is seen, or that arrives while it lasts, is answered SLVERR (read data zero); a write may or
  may not have taken effect before the reset, and a register it reached is reset anyway. The
  port never hangs. An access held in the entries while the core-domain reset is seen starts as
  any other and is answered SLVERR.
* ``reg_rst`` alone resets the AXI4-Lite side; an access in flight, or held in the entries, is
  dropped with it, as the AXI4-Lite manager is reset with the same reset. AWREADY, WREADY and
  ARREADY are high, BVALID and RVALID low, from the second rising ``reg_clk`` edge with
  ``reg_rst_n`` low (the entries are empty; the manager holds its VALIDs low in reset). After
  ``reg_rst_n`` rises, raise no AXI4-Lite VALID before the second rising ``reg_clk`` edge with
  ``reg_rst_n`` high. A dropped access whose request reached the core
  domain before the reset was seen there (at most one) is executed once and runs to its
  answer, which is dropped on the core side; one whose request had not reached it is never
  executed. Until that answer the core half of the request crossing stays in reset, so the
  first access after the release waits for it, is executed once and is answered with its own
  data. No access is executed twice.
* Interrupt levels. Their synchronizers hold no event: ``reg_rst`` clears them and the
  interrupt outputs, and two reg cycles after the release the outputs show the core-domain
  levels again (interrupt status and enables are core-domain registers, which ``reg_rst`` does
  not reset); ``core_rst`` clears the levels themselves, and the outputs follow two reg cycles
  later.

Checkers
--------

``dv/sva/ers_regs_chk.sv``, bound into ``ers_regs`` by ``ers_regs_bind.sv`` (its AXI4-Lite
checks on the signals of ``ers_regs_axil``): every access
being sent or waiting for its answer is answered within 256 reg cycles (no hang, whatever the
core domain does); while the core-domain reset is seen no request enters the crossing, and an
access in flight is answered SLVERR in the next cycle; a response leaves the crossing only
while an access waits for it. On the core side, a request enters the register file only while
no access is in it or being dropped and ``reg_rst`` is not seen (but for a request pulse in the
first cycle it is seen, which left the crossing before), and an answer that is passed on finds
the response crossing free. Of the handshake registers: each READY falls only at a handshake
that does not start its access in that cycle and rises only when its access starts; an access
starts only while the block is idle, one at a time, with its requests held or arriving; BVALID
and RVALID equal the response state of a write and of a read. The AXI4-Lite protocol checker
is bound at the top level. The same checker (bound into ``ers_regs``, so that it reaches both
halves) checks the parity pieces in the core domain: a report sets ``ERR_CAUSE.PARITY`` and
``IRQ_STATUS.ERROR`` in the next cycle; ``PAR_CAPTURE.VALID`` equals ``ERR_CAUSE.PARITY``; an
empty capture, or one being cleared, takes the lowest reporting RAM and its address (found by
a search of the checker's own); a valid capture that is not cleared holds; a clear with no
report empties it.

Tests
-----

The register bench (``make test``, benches ``top_boot_regs`` and ``top_enterprise_regs``) and, in
boot, the traffic and error benches (``top_boot_traffic``, ``top_boot_errors``) were run with the
registered handshakes; all pass except ``top_boot_errors.AbortSolverTest``, the known failure of
the known-issues list. ``RegsAwWOrderTest`` sends AW before W and W before AW by 1 to 20 cycles, a
read while a write waits for its other half (answered meanwhile), a W-first write to an unmapped
address (SLVERR, nothing written) and a W-first byte store with AWADDR bits 1:0 set (only the
strobed byte written). The error bench's ``RegCoreResetTest`` resets the core domain during a read
and a write in flight and issues accesses during the reset: each completes, with SLVERR where the
reset caught it, and the port answers normally afterwards. ``RegResetAloneTest`` (register
benches) resets ``reg_rst`` alone after an odd and an even number of accesses, the last a
snapshot or a ``SCRATCH`` write, with the core clock faster and slower than the register clock,
and during an access: the first access after the release answers with its own data and each
access is executed once. With both halves of the crossings reset on either reset, the register
benches of both configurations pass (every test, ``RegResetAloneTest`` included), as do
``RegCoreResetTest`` and ``ResetTrafficTest`` of both configurations and the common cells' bench
(``CdcRatiosTest``), all on quick builds.
``RegResetDroppedTest`` (register benches) aims ``reg_rst`` alone, for the minimum hold, at a
``SCRATCH`` write, a snapshot and a read in flight, at each ``reg_clk`` and each ``core_clk`` edge
from the request handshake to past the access's round trip, with the core clock 5x, 1.67x, 0.71x
and 0.25x the register clock: in each configuration 170 of its 672 attempts are writes or
snapshots that took effect although their answer was never given (the dropped answer), and all
its checks hold (no answer on the port for a dropped access, the next access answered with its own
data, each access executed at most once, decode jobs through and after the sweep complete), on
quick builds.

With ``PAR_CAPTURE``, the parity cause and the checker bound into ``ers_regs``, the register
benches ``top_boot_regs`` and ``top_enterprise_regs`` pass (every test), as do the monitor
benches ``top_boot_dbg`` and ``top_enterprise_dbg``, whose ``IrqErrorHaltTest`` covers the
other causes; the capture (first report, lowest RAM, hold, clear, clear under a wrong byte
strobe) was checked through the registers with trace RAM reports by a check that is not part of
the test suite. Not run: the suite's parity tests; a synthesis of the block with parity.

Timing
------

``make synth CONFIG=boot UNIT=ers_regs`` (the block before parity; before placement, ideal
clocks): worst setup slack
core_clk +1044.8 ps (a unit's answer into the response register), reg_clk +1291.3 ps (the core_rst
input, timed on core_clk, into its reset synchronizer on reg_clk: a path between the clocks of the
unit run) and, with the reset inputs' paths left out, +6652.8 ps (AXI4-Lite inputs into the
request register); hold +45.6 ps (core_clk) and +49.8 ps (reg_clk) at the slow corner, -2.6 ps
(core_clk, the error interrupt level) and -1.1 ps (reg_clk, the interrupt synchronizer) at the
fast corner, left to the layout's hold repair. In that netlist no path leads from an input port to
an output port: OpenSTA finds none from any input to any output, unconstrained paths included, and
every AXI4-Lite output but the constant bit 0 of BRESP and RRESP starts at a register.
