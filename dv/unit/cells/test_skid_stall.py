"""ers_skid: output held off with the input always offered: exactly two beats are taken (the
output register and the skid entry), then in_ready stays low; after release every beat comes
out in order. Repeated with stalls starting at different phases."""

import pyuvm

from skid_base_test import SKID_SCOPES, SkidBaseTest
from unit.lib.unit_test_base import scoped


class SkidStallTest(SkidBaseTest):
    stall = 0.0

    async def body(self):
        for rnd in range(6):
            self.sink.ready_fn = lambda cycle: 0
            taken = len(self.fire_cycle)
            self.put_random(10)
            await self.engine.cycles(20)
            got = len(self.fire_cycle) - taken
            if got != 2:
                self.engine.error(f"round {rnd}: {got} beats taken while the output was held, "
                                  f"expected 2")
            if int(self.dut.in_ready.value):
                self.engine.error(f"round {rnd}: in_ready high with both entries full")
            gap = rnd
            self.sink.ready_fn = lambda cycle, g=gap: (cycle % (g + 2)) != 0
            await self.drain()


for _scope in SKID_SCOPES:
    pyuvm.test()(scoped(SkidStallTest, _scope))
