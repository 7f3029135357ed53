"""ers_skid: random valid and ready on both sides in phases of different ratios; no beat lost
or duplicated and order kept."""

import pyuvm

from skid_base_test import SKID_SCOPES, SkidBaseTest
from unit.lib.unit_test_base import scoped


class SkidRandomTest(SkidBaseTest):
    async def body(self):
        for stall, ready in ((0.0, 0.5), (0.5, 1.0), (0.3, 0.7), (0.8, 0.2)):
            self.src.stall = stall
            self.sink.ready_prob = ready
            self.put_random(600)
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} beats")


for _scope in SKID_SCOPES:
    pyuvm.test()(scoped(SkidRandomTest, _scope))
