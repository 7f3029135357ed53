Register block (ers_regs)
=========================

Function
--------

AXI4-Lite subordinate (32-bit data, 16-bit byte address) on ``reg_clk``; one clock-domain
crossing of every access to ``core_clk``; the global registers; the address decoder that
forwards the queue, profile and monitor ranges to their owners on ``ers_regbus_if``; the
interrupt status and the interrupt levels synchronized back to ``reg_clk``.

Structure
---------

``ers_regs_axil`` (reg_clk)
  Accepts one access at a time. A write needs AWVALID and WVALID together (the subordinate
  may wait for both); a read needs ARVALID; when both wait they take turns. The request
  ``{we, addr, wdata, wstrb}`` is registered and crosses through ``ers_cdc_handshake``: the
  data register is held stable while a request toggle crosses a two-flop synchronizer; the
  response ``{rdata, err}`` returns through a second handshake. ``err`` gives SLVERR. A
  core-domain reset during an access answers it SLVERR (hazards below).

``ers_regs_file`` (core_clk)
  Decodes the address: ``0x0000-0x0FFF`` global (answered the next cycle), ``0x1000`` queue
  manager, ``0x2000`` profile unit, ``0x3000`` and ``0x8000-0xFFFF`` monitor; others SLVERR.
  A unit access holds ``req`` until the owner's one-cycle ``ack``. Status registers are set by
  event pulses and cleared by writing 1; a set in the same cycle as the clear wins, so no event
  is lost. Interrupt levels (status AND enable) are registered before the synchronizers.

Latency
-------

An access takes about three core cycles to cross in, the owner's answer time (one cycle for
global registers), and about three reg cycles back, plus the AXI4-Lite handshakes. Interrupt
levels follow the core-domain status by one core cycle and two reg cycles.

Hazards
-------

* Only one access is in flight, so the response crossing is always free when the core side
  answers; the request payload stays stable for the whole crossing.
* Core-domain reset. ``core_rst`` enters ``reg_clk`` through a reset synchronizer
  (``ers_rst_sync``): it is seen one reg cycle after it rises, before any crossing toggle
  cleared by the reset can arrive (a toggle takes two synchronizer flops and a register), and
  released two reg cycles after it falls. While it is seen, the reg-side halves of both
  crossings are held in reset, so both sides restart with their toggles cleared and no stale
  response can appear. An access that is being sent or waits for its answer when the reset is
  seen, or that arrives while it lasts, is answered SLVERR (read data zero); a write may or may
  not have taken effect before the reset, and a register it reached is reset anyway. The port
  never hangs. The core reset must be held for at least three ``reg_clk`` cycles (the reset
  synchronizer's input rule); a shorter pulse may be missed by the register clock domain.
* ``reg_rst`` alone resets the AXI4-Lite side; an access in flight is dropped with it, as the
  AXI4-Lite manager is reset with the same reset.

Checkers
--------

``dv/sva/ers_regs_chk.sv``, bound into ``ers_regs_axil`` by ``ers_regs_bind.sv``: every access
being sent or waiting for its answer is answered within 256 reg cycles (no hang, whatever the
core domain does); while the core-domain reset is seen no request enters the crossing, and an
access in flight is answered SLVERR in the next cycle; a response leaves the crossing only
while an access waits for it. The AXI4-Lite protocol checker is bound at the top level.

Run at the top level in both configurations: the register bench, and the error bench's test of
a core-domain reset during a register access in flight (reads and writes caught at several
points of the crossing, and accesses during the reset: each completes, with SLVERR where the
reset caught it, and the port answers normally afterwards); both pass.
