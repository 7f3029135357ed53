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
  response ``{rdata, err}`` returns through a second handshake. ``err`` gives SLVERR.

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
* A core-domain reset while an access is in flight loses its response; both resets are
  expected to be asserted together (see the known-issues list).
