"""ers_fifo: random traffic in phases (writer faster, reader faster, both random, both full
rate), every transfer checked in order and the state checked every cycle."""

import pyuvm

from fifo_base_test import FIFO_SCOPES, FifoBaseTest
from unit.lib.unit_test_base import scoped


class FifoRandomTest(FifoBaseTest):
    async def body(self):
        for stall, ready in ((0.1, 0.3), (0.7, 0.9), (0.4, 0.6), (0.0, 1.0)):
            self.src.stall = stall
            self.sink.ready_prob = ready
            self.put_random(500)
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} entries, {self.model.both_fired} cycles "
                         f"with simultaneous read and write")


for _scope in FIFO_SCOPES:
    pyuvm.test()(scoped(FifoRandomTest, _scope))
