"""ers_fifo: fill with the read side held off until wr_ready drops (exactly DEPTH entries,
count = DEPTH), hold full for a while (no entry accepted), then drain to empty in order."""

import pyuvm

from fifo_base_test import FIFO_SCOPES, FifoBaseTest
from unit.lib.unit_test_base import scoped


class FifoFillDrainTest(FifoBaseTest):
    stall = 0.0

    async def body(self):
        depth = self.params.depth
        for _ in range(3):
            self.sink.ready_fn = lambda cycle: 0
            self.put_random(depth + 3)
            await self.engine.cycles(depth + 10)
            if int(self.dut.count.value) != depth or int(self.dut.wr_ready.value):
                self.engine.error(f"not full after filling: count {int(self.dut.count.value)}")
            if self.model.max_count != depth:
                self.engine.error(f"stored {self.model.max_count} entries, DEPTH {depth}")
            self.sink.ready_fn = lambda cycle: 1
            await self.drain()
            if int(self.dut.count.value) != 0 or int(self.dut.rd_valid.value):
                self.engine.error("not empty after draining")
            self.model.max_count = 0


for _scope in FIFO_SCOPES:
    pyuvm.test()(scoped(FifoFillDrainTest, _scope))
