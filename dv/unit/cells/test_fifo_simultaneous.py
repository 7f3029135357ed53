"""ers_fifo: a cycle with a write and a read offered together at every fill level 0..DEPTH.
Empty: only the write is taken (no fall-through); full: only the read; in between both, and
the count is unchanged. The model checks every cycle's state."""

import pyuvm

from fifo_base_test import FIFO_SCOPES, FifoBaseTest
from unit.lib.unit_test_base import scoped


class FifoSimultaneousTest(FifoBaseTest):
    stall = 0.0

    async def body(self):
        depth = self.params.depth
        for level in range(depth + 1):
            # Fill to the level with the read side off.
            self.sink.ready_fn = lambda cycle: 0
            self.put_random(level)
            await self.engine.wait_until(lambda: self.src.idle(), 100, "fill")
            await self.engine.cycles(2)
            if len(self.model.entries) != level:
                self.engine.error(f"filled {len(self.model.entries)}, wanted {level}")
            before = self.model.both_fired
            # One cycle with both sides offered.
            self.put_random(1)
            start = self.engine.cycle + 1
            self.sink.ready_fn = lambda cycle, s=start: cycle == s
            await self.engine.cycles(3)
            both = self.model.both_fired - before
            want = 1 if 0 < level < depth else 0
            if both != want:
                self.engine.error(f"level {level}: {both} cycles with write and read taken "
                                  f"together, expected {want}")
            self.sink.ready_fn = lambda cycle: 1
            await self.drain()


for _scope in FIFO_SCOPES:
    pyuvm.test()(scoped(FifoSimultaneousTest, _scope))
