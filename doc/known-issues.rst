Known issues
============

Each failing test, missed target, unbuilt feature and known weakness, a line and a reason each.

Unbuilt features
----------------

* Debug and performance monitor (``ers_dbg``): not built; the monitor range and the debug
  window answer SLVERR, no counters, trace, injection or halt.
* RAM wrappers map to behavioural arrays only; the mapping of arrays over 4,096 bits to the
  platform's macros for the layout flow is not written, so ``make pnr`` and ``make synth`` do
  not exist yet.
* Coverage, formal and mutant targets are not set up: not every unit runs at the top level yet.

Known weaknesses
----------------

* Register block: a core-domain reset during a register access in flight loses that access's
  response and hangs the AXI4-Lite port until reg_clk is reset too; both resets are expected
  together.
